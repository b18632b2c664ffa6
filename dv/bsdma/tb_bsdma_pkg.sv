package tb_bsdma_pkg;

  // one NAL unit as the reference parser finds it in a byte stream
  class nal_c;
    int unsigned  offset;
    byte unsigned rbsp     [$];
    bit           epb      [$];
    int           nal_type;
    int           layer_id;
    int           tid;

    function bit vcl();
      return rbsp.size() >= 1 && nal_type <= 31;
    endfunction

    function bit bit_at(int unsigned pos);
      return rbsp[pos/8][7-(pos%8)];
    endfunction

    // emulation-prevention bytes that precede an RBSP byte at or before the pointer's byte
    function int unsigned removed_at(int unsigned pos);
      int unsigned count;
      count = 0;
      for (int unsigned j = 0; j <= pos / 8 && j < rbsp.size(); j++) begin
        count += epb[j];
      end
      return count;
    endfunction

    function logic [63:0] header_bits();
      logic [63:0] bits;
      bits = '0;
      for (int k = 0; k < 8; k++) begin
        if (k + 2 < rbsp.size()) begin
          bits[63-8*k-:8] = rbsp[k+2];
        end
      end
      return bits;
    endfunction
  endclass

  // byte stream to NAL units, written from the byte stream syntax and nal_unit() of the standard
  function automatic void parse_stream(input byte unsigned stream[$], ref nal_c nals[$]);
    int unsigned size;
    int unsigned pos;
    int unsigned start;
    int unsigned stop;
    nal_c        nal;

    size = stream.size();
    nals.delete();
    pos = 0;
    forever begin
      // next start code prefix
      while (pos + 2 < size && !(stream[pos] == 8'h00 && stream[pos+1] == 8'h00 && stream[pos+2] == 8'h01)) begin
        pos++;
      end
      if (pos + 2 >= size) begin
        break;
      end
      start = pos + 3;
      stop  = start;
      // the NAL unit ends before 00 00 00, 00 00 01 or the end of the stream
      while (stop < size && !(stop + 2 < size && stream[stop] == 8'h00 && stream[stop+1] == 8'h00
                              && stream[stop+2] <= 8'h01)) begin
        stop++;
      end
      // trailing zero bytes belong to the byte stream
      while (stop > start && stream[stop-1] == 8'h00) begin
        stop--;
      end
      nal = new();
      nal.offset = start;
      begin
        int unsigned n;
        bit          pending;
        n       = stop - start;
        pending = 1'b0;
        for (int unsigned i = 0; i < n; i++) begin
          if (i + 2 < n && stream[start+i] == 8'h00 && stream[start+i+1] == 8'h00
              && stream[start+i+2] == 8'h03) begin
            nal.rbsp.push_back(8'h00);
            nal.epb.push_back(pending);
            nal.rbsp.push_back(8'h00);
            nal.epb.push_back(1'b0);
            pending = 1'b1;
            i += 2;
          end else begin
            nal.rbsp.push_back(stream[start+i]);
            nal.epb.push_back(pending);
            pending = 1'b0;
          end
        end
      end
      nal.nal_type = nal.rbsp.size() >= 1 ? int'(nal.rbsp[0][6:1]) : 63;
      nal.layer_id = nal.rbsp.size() >= 2 ? int'({nal.rbsp[0][0], nal.rbsp[1][7:3]}) : 0;
      nal.tid      = nal.rbsp.size() >= 2 ? int'(nal.rbsp[1][2:0]) : 0;
      nals.push_back(nal);
      pos = stop;
    end
  endfunction

  // random payload rich in zero runs and the bytes 00 to 03
  function automatic byte unsigned random_byte(int unsigned zero_pct);
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < zero_pct) begin
      return 8'h00;
    end else if (roll < zero_pct + 15) begin
      return byte'($urandom_range(3));
    end
    return byte'($urandom_range(255));
  endfunction

  // emulation prevention as an encoder applies it
  function automatic void escape(input byte unsigned rbsp[$], ref byte unsigned out[$]);
    int zeros;
    zeros = 0;
    out.delete();
    foreach (rbsp[i]) begin
      if (zeros >= 2 && rbsp[i] <= 8'h03) begin
        out.push_back(8'h03);
        zeros = 0;
      end
      out.push_back(rbsp[i]);
      zeros = rbsp[i] == 8'h00 ? zeros + 1 : 0;
    end
    if (rbsp.size() > 0 && rbsp[rbsp.size()-1] == 8'h00) begin
      out.push_back(8'h03);
    end
  endfunction

  // an RBSP with a NAL unit header, random payload and either a stop byte or cabac_zero_words
  function automatic void random_rbsp(int unsigned max_len, int unsigned zero_pct,
                                      bit cabac_zero_words, ref byte unsigned rbsp[$]);
    int unsigned len;
    int          nal_type;
    int          pick;
    rbsp.delete();
    pick = $urandom_range(9);
    if (pick < 5) begin
      nal_type = $urandom_range(9);
    end else if (pick < 7) begin
      nal_type = 16 + $urandom_range(5);
    end else if (pick < 9) begin
      nal_type = 32 + $urandom_range(8);
    end else begin
      nal_type = $urandom_range(63);
    end
    rbsp.push_back(byte'(nal_type << 1));
    rbsp.push_back(byte'(1 + $urandom_range(6)) | ($urandom_range(9) == 0 ? byte'($urandom_range(31
                   ) << 3) : 8'h00));
    len = $urandom_range(max_len);
    repeat (len) begin
      rbsp.push_back(random_byte(zero_pct));
    end
    rbsp.push_back(byte'(8'h80 | $urandom_range(127)));
    if (cabac_zero_words) begin
      repeat (1 + $urandom_range(
          3
      )) begin
        rbsp.push_back(8'h00);
        rbsp.push_back(8'h00);
      end
    end
  endfunction

endpackage
