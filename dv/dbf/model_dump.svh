// the hexadecimal fields of a dump line, kind word first
function automatic void split_line(input string line, output string words[$]);
  string word;
  words.delete();
  word = "";
  for (int k = 0; k < line.len(); k++) begin
    byte character = line.getc(k);
    // spaces, tabs, carriage returns and line feeds, by code: the simulator reads "\r" as a plain r
    if (character == 8'd32 || character == 8'd9 || character == 8'd13 || character == 8'd10) begin
      if (word.len() != 0) words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(character)};
    end
  end
  if (word.len() != 0) words.push_back(word);
endfunction

// a 128-bit field, written as 32 hexadecimal digits
function automatic logic [127:0] wide_field(input string words[$], input int index);
  logic [127:0] value = '0;
  string digits;
  if (index >= words.size()) begin
    $error("dump line %s has no field %0d", words.size() ? words[0] : "", index);
    errors++;
    return '0;
  end
  digits = words[index];
  for (int k = 0; k < digits.len(); k++) begin
    string digit = digits.substr(k, k);
    value = (value << 4) | 128'(digit.atohex());
  end
  return value;
endfunction

function automatic int field(input string words[$], input int index);
  if (index >= words.size()) begin
    $error("dump line %s has no field %0d", words.size() ? words[0] : "", index);
    errors++;
    return 0;
  end
  return int'(words[index].atohex());
endfunction

// a 4-bit field of a dump is a two's complement value
function automatic int signed_field(input string words[$], input int index, input int bits);
  int value = field(words, index);
  return value >= (1 << (bits - 1)) ? value - (1 << bits) : value;
endfunction

// records of picture `picture` (decode order) of one stream dump: the lines from its pic to its pic_end
task automatic read_records(input string path, input int picture, output string records[$]);
  int file;
  int seen = -1;
  string line;
  records.delete();
  file = $fopen(path, "r");
  if (file == 0) begin
    $error("cannot open %s", path);
    errors++;
    return;
  end
  while ($fgets(line, file)) begin
    if (line.substr(0, 3) == "pic ") seen++;
    if (seen == picture) begin
      records.push_back(line);
      if (line.substr(0, 6) == "pic_end") break;
    end
  end
  $fclose(file);
  if (records.size() == 0) begin
    $error("%s holds no picture %0d", path, picture);
    errors++;
  end
endtask

// planar picture of the dumps: 8-bit samples as bytes, deeper ones as 16-bit little endian
task automatic read_planes(input string path, input int depth, ref int samples[3][MAX_H][MAX_W]);
  int file;
  int bytes = depth > 8 ? 2 : 1;
  file = $fopen(path, "rb");
  if (file == 0) begin
    $error("cannot open %s", path);
    errors++;
    return;
  end
  for (int plane = 0; plane < 3; plane++) begin
    int plane_width = plane ? width / 2 : width;
    int plane_height = plane ? height / 2 : height;
    for (int y = 0; y < plane_height; y++) begin
      for (int x = 0; x < plane_width; x++) begin
        int value = 0;
        for (int b = 0; b < bytes; b++) begin
          int character = $fgetc(file);
          if (character < 0) begin
            $error("%s ends early", path);
            errors++;
            $fclose(file);
            return;
          end
          value += character << (8 * b);
        end
        samples[plane][y][x] = value;
      end
    end
  end
  $fclose(file);
endtask

// the model's dumps of +clip (damaged first with +damage=MODE:UNIT) into folder +dump, made by the model
// at test time
task automatic run_model(output string dir);
  string clip;
  string damage;
  string model_clip;
  dir = "";
  if (!$value$plusargs("clip=%s", clip) || !$value$plusargs("dump=%s", dir)) begin
    $error("a model test needs +clip and +dump");
    errors++;
    return;
  end
  model_clip = clip;
  if ($value$plusargs("damage=%s", damage)) begin
    int colon = -1;
    for (int k = 0; k < damage.len(); k++) begin
      if (damage[k] == ":") colon = k;
    end
    model_clip = {dir, ".hevc"};
    if (colon < 0 || $system($sformatf("python3 ../../dv/top/damage_clip.py %s %s %s %s", clip, model_clip,
                                       damage.substr(0, colon - 1), damage.substr(colon + 1, damage.len() - 1))) != 0) begin
      $error("no damaged copy of %s made with %s", clip, damage);
      errors++;
      return;
    end
  end
  if ($system($sformatf("../../dv/mvd/model_dump.sh %s %s %s", model_clip, dir,
                        model_clip == clip ? "" : "damaged")) != 0) begin
    $error("the reference model did not run on %s", model_clip);
    errors++;
  end
endtask
