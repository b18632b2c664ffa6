package resid_enc_pkg;
  import cabac_enc_pkg::*;

  localparam int CTX_TS   = 40;
  localparam int CTX_LX   = 42;
  localparam int CTX_LY   = 60;
  localparam int CTX_CSBF = 78;
  localparam int CTX_SIG  = 82;
  localparam int CTX_GT1  = 124;
  localparam int CTX_GT2  = 148;

  // 6.5.3 to 6.5.5: entry k of a scan over a square of side size, as x and y
  function automatic void scan_pos(int size, int scan, int k, output int sx, output int sy);
    int i, x, y;
    if (scan == 1) begin
      sx = k % size;
      sy = k / size;
      return;
    end
    if (scan == 2) begin
      sx = k / size;
      sy = k % size;
      return;
    end
    i = 0;
    x = 0;
    y = 0;
    sx = 0;
    sy = 0;
    while (i < size * size) begin
      while (y >= 0) begin
        if (x < size && y < size) begin
          if (i == k) begin
            sx = x;
            sy = y;
          end
          i++;
        end
        y--;
        x++;
      end
      y = x;
      x = 0;
    end
  endfunction

  // one transform block and the options that shape its syntax
  class tu_block;
    int log2;
    int cidx;
    int scan;
    bit ts;
    bit ts_allowed;
    bit tqb;
    bit sdh;
    int coeff [32][32];
  endclass

  class resid_encoder;
    cabac_encoder enc;
    int           bin_count;
    // bins up to the last one of the first level outside -32768..32767, -1 while there is none
    int           range_bin;
    // bins up to the 18th one of the first coeff_abs_level_remaining prefix that has 18, -1 while there is none
    int           prefix_bin;

    function new(cabac_encoder e);
      enc = e;
      bin_count = 0;
      range_bin = -1;
      prefix_bin = -1;
    endfunction

    function void prefix_one(inout int ones);
      byp(1);
      ones++;
      if (ones == 18 && prefix_bin < 0) prefix_bin = bin_count;
    endfunction

    function void dec(int ctx, bit b);
      enc.encode_decision(ctx, b);
      bin_count++;
    endfunction

    function void byp(bit b);
      enc.encode_bypass(b);
      bin_count++;
    endfunction

    function void byp_bits(int v, int n);
      for (int i = n - 1; i >= 0; i--) byp((v >> i) & 1);
    endfunction

    // 9.3.4.2.3 context of a last_sig_coeff prefix bin
    function int last_ctx(tu_block t, int bin_idx);
      int offset, shift;
      if (t.cidx == 0) begin
        offset = 3 * (t.log2 - 2) + ((t.log2 - 1) >> 2);
        shift = (t.log2 + 1) >> 2;
      end else begin
        offset = 15;
        shift = t.log2 - 2;
      end
      return offset + (bin_idx >> shift);
    endfunction

    // 9.3.3.x prefix and suffix of a last position
    function void encode_last_prefix(tu_block t, int base_ctx, int v, output int prefix, output int suffix,
                                     output int suffix_len);
      int cmax;
      cmax = (t.log2 << 1) - 1;
      if (v < 4) begin
        prefix = v;
        suffix_len = 0;
        suffix = 0;
      end else begin
        prefix = 4;
        while (!((1 << ((prefix >> 1) - 1)) * (2 + (prefix & 1)) <= v &&
                 v < (1 << (((prefix + 1) >> 1) - 1)) * (2 + ((prefix + 1) & 1))) && prefix < cmax) begin
          prefix++;
        end
        suffix_len = (prefix >> 1) - 1;
        suffix = v - (1 << suffix_len) * (2 + (prefix & 1));
      end
      for (int i = 0; i < prefix; i++) dec(base_ctx + last_ctx(t, i), 1);
      if (prefix < cmax) dec(base_ctx + last_ctx(t, prefix), 0);
    endfunction

    // 9.3.4.2.5
    function int sig_ctx(tu_block t, int xc, int yc, int prev_csbf);
      int ctx_map [16] = '{0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
      int sig, xp, yp;
      if (t.log2 == 2) begin
        sig = ctx_map[(yc << 2) + xc];
      end else if (xc + yc == 0) begin
        sig = 0;
      end else begin
        xp = xc & 3;
        yp = yc & 3;
        if (prev_csbf == 0) sig = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
        else if (prev_csbf == 1) sig = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
        else if (prev_csbf == 2) sig = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
        else sig = 2;
        if (t.cidx == 0) begin
          if ((xc >> 2) + (yc >> 2) > 0) sig += 3;
          if (t.log2 == 3) sig += (t.scan == 0) ? 9 : 15;
          else sig += 21;
        end else begin
          if (t.log2 == 3) sig += 9;
          else sig += 12;
        end
      end
      return t.cidx == 0 ? sig : 27 + sig;
    endfunction

    // 9.3.3.11: TR prefix with cMax 4 << rice, then EGk with k = rice + 1
    function void encode_remaining(int v, int rice);
      int cmax, prefix_val, k, rest, ones;
      cmax = 4 << rice;
      prefix_val = v < cmax ? v : cmax;
      ones = 0;
      for (int i = 0; i < (prefix_val >> rice); i++) prefix_one(ones);
      if (prefix_val < cmax) begin
        byp(0);
        if (rice > 0) byp_bits(prefix_val & ((1 << rice) - 1), rice);
      end else begin
        rest = v - cmax;
        k = rice + 1;
        forever begin
          if (rest >= (1 << k)) begin
            prefix_one(ones);
            rest -= 1 << k;
            k++;
          end else begin
            byp(0);
            byp_bits(rest, k);
            break;
          end
        end
      end
    endfunction

    // residual_coding of 7.3.8.11; sign data hiding must already agree with the levels
    function void encode(tu_block t);
      int size, sbs, nsb;
      int last_sb, last_pos, lx, ly;
      int csbf [8][8];
      int c1;
      size = 1 << t.log2;
      sbs = size / 4;
      nsb = sbs * sbs;
      if (t.ts_allowed) dec(CTX_TS + (t.cidx > 0), t.ts);

      // last significant coefficient in scan order
      last_sb = -1;
      for (int i = nsb - 1; i >= 0 && last_sb < 0; i--) begin
        int xs, ys;
        scan_pos(sbs, t.scan, i, xs, ys);
        for (int n = 15; n >= 0; n--) begin
          int xp, yp;
          scan_pos(4, t.scan, n, xp, yp);
          if (t.coeff[ys * 4 + yp][xs * 4 + xp] != 0) begin
            last_sb = i;
            last_pos = n;
            lx = xs * 4 + xp;
            ly = ys * 4 + yp;
            break;
          end
        end
      end

      begin
        int px, sx, lenx, py, sy, leny, ex, ey;
        ex = t.scan == 2 ? ly : lx;
        ey = t.scan == 2 ? lx : ly;
        encode_last_prefix(t, CTX_LX, ex, px, sx, lenx);
        encode_last_prefix(t, CTX_LY, ey, py, sy, leny);
        if (lenx > 0) byp_bits(sx, lenx);
        if (leny > 0) byp_bits(sy, leny);
      end

      for (int a = 0; a < 8; a++) for (int b = 0; b < 8; b++) csbf[a][b] = 0;
      c1 = 1;
      for (int i = last_sb; i >= 0; i--) begin
        int xs, ys, any, infer_dc, first_n;
        int sig [16];
        int absl [16];
        int neg [16];
        int nsig, first_sig, last_sig, greater1, gt1_pos, ctx_set, rice, k;
        int gt1 [16];
        int prev;
        scan_pos(sbs, t.scan, i, xs, ys);
        any = 0;
        for (int n = 0; n < 16; n++) begin
          int xp, yp, v;
          scan_pos(4, t.scan, n, xp, yp);
          v = t.coeff[ys * 4 + yp][xs * 4 + xp];
          sig[n] = v != 0;
          absl[n] = v < 0 ? -v : v;
          neg[n] = v < 0;
          gt1[n] = 0;
          any |= sig[n];
        end
        prev = 0;
        if (xs < sbs - 1) prev += csbf[ys][xs + 1];
        if (ys < sbs - 1) prev += 2 * csbf[ys + 1][xs];
        infer_dc = 0;
        if (i < last_sb && i > 0) begin
          dec(CTX_CSBF + ((prev != 0) ? 1 : 0) + (t.cidx > 0 ? 2 : 0), any);
          csbf[ys][xs] = any;
          infer_dc = 1;
        end else begin
          csbf[ys][xs] = 1;
        end
        if (csbf[ys][xs] == 0) continue;

        first_n = i == last_sb ? last_pos - 1 : 15;
        for (int n = first_n; n >= 0; n--) begin
          int xp, yp;
          if (n == 0 && infer_dc) break;
          scan_pos(4, t.scan, n, xp, yp);
          dec(CTX_SIG + sig_ctx(t, xs * 4 + xp, ys * 4 + yp, prev), sig[n]);
          if (sig[n]) infer_dc = 0;
        end

        nsig = 0;
        first_sig = 16;
        last_sig = -1;
        for (int n = 15; n >= 0; n--) begin
          if (sig[n]) begin
            nsig++;
            if (last_sig < 0) last_sig = n;
            first_sig = n;
          end
        end
        if (nsig == 0) continue;

        // greater1 and greater2 flags (9.3.4.2.6, 9.3.4.2.7)
        ctx_set = (i == 0 || t.cidx > 0) ? 0 : 2;
        if (c1 == 0) ctx_set++;
        greater1 = 1;
        gt1_pos = -1;
        k = 0;
        for (int n = 15; n >= 0 && k < 8; n--) begin
          if (!sig[n]) continue;
          gt1[n] = absl[n] > 1;
          dec(CTX_GT1 + (t.cidx > 0 ? 16 : 0) + 4 * ctx_set + (greater1 > 3 ? 3 : greater1), gt1[n]);
          if (gt1[n] && gt1_pos < 0) gt1_pos = n;
          if (greater1 > 0) greater1 = gt1[n] ? 0 : greater1 + 1;
          k++;
        end
        c1 = greater1;
        if (gt1_pos >= 0) dec(CTX_GT2 + (t.cidx > 0 ? 4 : 0) + ctx_set, absl[gt1_pos] > 2);

        // signs, the first in scan order hidden when the span allows
        for (int n = 15; n >= 0; n--) begin
          if (!sig[n]) continue;
          if (t.sdh && !t.tqb && last_sig - first_sig > 3 && n == first_sig) continue;
          byp(neg[n]);
        end

        // coeff_abs_level_remaining
        rice = 0;
        k = 0;
        for (int n = 15; n >= 0; n--) begin
          int base, threshold;
          if (!sig[n]) continue;
          base = 1 + gt1[n] + (n == gt1_pos ? (absl[n] > 2) : 0);
          threshold = k < 8 ? ((n == gt1_pos) ? 3 : 2) : 1;
          if (base == threshold) begin
            encode_remaining(absl[n] - base, rice);
            if (range_bin < 0 && (absl[n] > 32768 || (absl[n] == 32768 && !neg[n]))) range_bin = bin_count;
            if (absl[n] > 3 * (1 << rice)) rice = rice + 1 > 4 ? 4 : rice + 1;
          end
          k++;
        end
      end
    endfunction
  endclass

endpackage
