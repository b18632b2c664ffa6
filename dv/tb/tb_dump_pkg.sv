package tb_dump_pkg;

  typedef logic [127:0] value_t;

  function automatic value_t hex_value(input string token);
    value_t v;
    v = '0;
    for (int i = 0; i < token.len(); i++) begin
      byte c;
      c = token[i];
      v = v << 4;
      if (c >= "0" && c <= "9") begin
        v[3:0] = 4'(c - "0");
      end else if (c >= "a" && c <= "f") begin
        v[3:0] = 4'(c - "a" + 10);
      end
    end
    return v;
  endfunction

  function automatic void split(input string line, output string kind, output value_t values[$]);
    string token;
    values.delete();
    kind  = "";
    token = "";
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = i < line.len() ? line[i] : " ";
      // separators by code, so that no escape sequence is needed
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (token.len() != 0) begin
          if (kind.len() == 0) begin
            kind = token;
          end else begin
            values.push_back(hex_value(token));
          end
        end
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
  endfunction

  // fields packed most significant first, in declaration order
  function automatic value_t pack(input value_t values[$], input int widths[$]);
    value_t v;
    v = '0;
    for (int i = 0; i < widths.size(); i++) begin
      v = (v << widths[i]) | (values[i] & ((value_t'(1) << widths[i]) - 1));
    end
    return v;
  endfunction

  typedef struct {
    string   kind;
    value_t  values[$];
  } rec_t;

  function automatic void read_file(input string name, output rec_t recs[$]);
    int    fd;
    string line;
    recs.delete();
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $error("cannot open %s", name);
      return;
    end
    while ($fgets(line, fd) != 0) begin
      rec_t r;
      split(line, r.kind, r.values);
      if (r.kind.len() != 0) begin
        recs.push_back(r);
      end
    end
    $fclose(fd);
  endfunction

endpackage
