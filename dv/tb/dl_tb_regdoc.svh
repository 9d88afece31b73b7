// =============================================================================
// dl_tb_regdoc.svh : register fields read from the register map document
// =============================================================================

typedef struct {
  string reg_name;
  string name;
  int    hi;
  int    lo;
  string access;
  string reset;
} field_t;

typedef struct {
  string name;
  string offset;
  string access;
} summary_t;

// Rows of the csv tables in the register map are taken as the expected
// fields, access types and reset values of the regs test.
class dl_regdoc;
  summary_t summary          [$];
  field_t   fields           [$];
  longint   acq_dwell[int];
  longint   acq_timeout[int];
  string    path;

  function new(string file);
    path = file;
    load(file);
  endfunction

  static function string trim(string text);
    int first;
    int last;
    first = 0;
    last  = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] inside {" ", "\t", "\n", "\r"})) last--;
    if (first > last) return "";
    return text.substr(first, last);
  endfunction

  // Cells of one row: "a", "b, c", "d"
  static function void split_row(string line, ref string cells[$]);
    string rest;
    int    start;
    cells.delete();
    rest  = trim(line);
    start = 1;
    for (int i = 1; i < rest.len(); i++) begin
      if (rest[i] == "\"" && (i == rest.len() - 1 || (rest[i+1] == "," && i + 3 < rest.len()
                                                     && rest[i+3] == "\""))) begin
        cells.push_back(rest.substr(start, i - 1));
        start = i + 4;
        i     = i + 3;
      end
    end
  endfunction

  function void load(string file);
    int    fd;
    string line;
    string cells[$];
    string kind;
    string title;
    string text;
    int    colon;
    field_t f;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("REGDOC: cannot open %s", file);
      return;
    end
    kind  = "";
    title = "";
    while ($fgets(
        line, fd
    ) > 0) begin
      text = trim(line);
      if (text.len() > 14 && text.substr(0, 13) == ".. csv-table::") begin
        title = trim(text.substr(14, text.len() - 1));
        kind  = "";
        continue;
      end
      if (text.len() > 9 && text.substr(0, 6) == ":header") begin
        split_row(trim(text.substr(9, text.len() - 1)), cells);
        if (cells.size() > 0 && cells[0] == "Offset") kind = "summary";
        else if (cells.size() > 0 && cells[0] == "Bits") kind = "single";
        else if (cells.size() > 0 && cells[0] == "Register") kind = "multi";
        else if (cells.size() > 0 && cells[0] == "s") kind = "acq";
        else kind = "";
        continue;
      end
      if (kind == "" || text.len() == 0 || text[0] != "\"") continue;
      split_row(text, cells);
      case (kind)
        "summary": if (cells.size() >= 3) summary.push_back('{cells[1], cells[0], cells[2]});
        "acq":
        if (cells.size() >= 5) begin
          acq_dwell[cells[0].atoi()]   = cells[3].atoi();
          acq_timeout[cells[0].atoi()] = cells[4].atoi();
        end
        default: begin
          if (kind == "multi" && cells.size() >= 5) begin
            f.reg_name = cells[0];
            cells.pop_front();
          end else begin
            f.reg_name = "";
            for (int i = 0; i < title.len() && title[i] != " "; i++)
            f.reg_name = {f.reg_name, string'(title[i])};
          end
          if (cells.size() < 4) continue;
          colon = -1;
          for (int i = 0; i < cells[0].len(); i++) if (cells[0][i] == ":") colon = i;
          if (colon < 0) begin
            f.hi = cells[0].atoi();
            f.lo = f.hi;
          end else begin
            f.hi = cells[0].substr(0, colon - 1).atoi();
            f.lo = cells[0].substr(colon + 1, cells[0].len() - 1).atoi();
          end
          f.name   = cells[1];
          f.access = cells[2];
          f.reset  = cells[3];
          fields.push_back(f);
        end
      endcase
    end
    $fclose(fd);
  endfunction

  // Numeric reset value, or 0 with known = 0 for a value set by a unit
  static function longint reset_value(string text, output bit known);
    longint value;
    known = 1;
    if (text == "LANES") return dl_pkg::LANES;
    if (text == "MAX_TAPS") return dl_pkg::MAX_TAPS;
    if (text == "LEAD_K") return dl_pkg::LEAD_K;
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      if ($sscanf(text.substr(2, text.len() - 1), "%h", value) == 1) return value;
    end else if (text.len() > 0 && text[0] inside {["0" : "9"]}) begin
      return text.atoi();
    end
    known = 0;
    return 0;
  endfunction

  function void fields_of(string reg_name, ref field_t result[$]);
    result.delete();
    foreach (fields[i]) if (fields[i].reg_name == reg_name) result.push_back(fields[i]);
  endfunction
endclass
