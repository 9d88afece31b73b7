// =============================================================================
// dl_tb_regmap.svh : register names loaded from the C header
// =============================================================================

// Addresses, shifts and masks are read from sw/dl_regs.h at run time, so the
// testbench holds no second copy of the map.
class dl_regmap;
  longint unsigned value[string];
  string           missing       [$];
  string           path;

  function new(string header);
    path = header;
    load(header);
  endfunction

  function void load(string header);
    int    fd;
    string line;
    string name;
    string text;
    fd = $fopen(header, "r");
    if (fd == 0) begin
      $display("REGMAP: cannot open %s", header);
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      name = "";
      text = "";
      if ($sscanf(line, " #define %s %s", name, text) == 2) begin
        if (has_args(name)) load_function(name, line);
        else if (parse(text, value[name]) == 0) value.delete(name);
      end
    end
    $fclose(fd);
  endfunction

  static function bit has_args(string name);
    for (int i = 0; i < name.len(); i++) if (name[i] == "(") return 1;
    return 0;
  endfunction

  // An address macro such as (0x800u + 0x80u * (b) + 4u * (w)) is kept as
  // its base under the bare name and its strides as <name>#1, <name>#2.
  function void load_function(string name, string line);
    string bare;
    string body;
    string token;
    int    start;
    int    count;
    longint unsigned number;
    bare = "";
    for (int i = 0; i < name.len() && name[i] != "("; i++) bare = {bare, string'(name[i])};
    start = 0;
    for (int i = 0; i + bare.len() <= line.len(); i++)
    if (line.substr(i, i + bare.len() - 1) == bare) begin
      start = i + bare.len();
      break;
    end
    while (start < line.len() && line[start] != ")") start++;
    body  = line.substr(start + 1, line.len() - 1);
    count = 0;
    token = "";
    for (int i = 0; i <= body.len(); i++) begin
      if (i < body.len() && body[i] inside {["0" : "9"], ["a" : "z"], ["A" : "Z"], "_"}) begin
        token = {token, string'(body[i])};
      end else begin
        if (token.len() > 0 && parse(token, number)) begin
          if (count == 0) value[bare] = number;
          else value[$sformatf("%s#%0d", bare, count)] = number;
          count++;
        end
        token = "";
      end
    end
  endfunction

  // Integer literal with optional parentheses, 0x prefix and U/L suffixes
  static function bit parse(string text, output longint unsigned result);
    string clean;
    byte   ch;
    clean = "";
    for (int i = 0; i < text.len(); i++) begin
      ch = text[i];
      if (ch != "(" && ch != ")") clean = {clean, string'(ch)};
    end
    while (clean.len() > 0 && (clean[clean.len()-1] inside {"u", "U", "l", "L"}))
    clean = clean.substr(0, clean.len() - 2);
    if (clean.len() == 0) return 0;
    if (clean.len() > 2 && (clean.substr(0, 1) == "0x" || clean.substr(0, 1) == "0X")) begin
      clean = clean.substr(2, clean.len() - 1);
      for (int i = 0; i < clean.len(); i++)
      if (!(clean[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
      return $sscanf(clean, "%h", result) == 1;
    end
    for (int i = 0; i < clean.len(); i++) if (!(clean[i] inside {["0" : "9"]})) return 0;
    return $sscanf(clean, "%d", result) == 1;
  endfunction

  function bit has(string name);
    return value.exists(name);
  endfunction

  function longint unsigned get(string name);
    if (!value.exists(name)) begin
      missing.push_back(name);
      $display("REGMAP: %s not in %s", name, path);
      return 0;
    end
    return value[name];
  endfunction
endclass
