// =============================================================================
// dl_tb_writer.svh : input, beat and snapshot files for the model
// =============================================================================

class dl_writer;
  string  dir;
  string  run_dir;
  longint lines;
  int     input_fd;
  int     beats_fd;
  int     snap_fd;
  bit     last_ready;
  bit     first_line;
  int     segment;

  function new(string outdir);
    dir      = outdir;
    segment  = 0;
    input_fd = 0;
    open(dir);
  endfunction

  function void open(string path);
    close();
    input_fd   = $fopen({path, "/input.txt"}, "w");
    beats_fd   = $fopen({path, "/beats.txt"}, "w");
    snap_fd    = $fopen({path, "/snapshots.txt"}, "w");
    first_line = 1;
    run_dir    = path;
    lines      = 0;
    if (input_fd == 0) $display("WRITER: cannot open %s/input.txt", path);
  endfunction

  function void close();
    if (input_fd != 0) begin
      $fclose(input_fd);
      $fclose(beats_fd);
      $fclose(snap_fd);
      input_fd = 0;
    end
  endfunction

  // A reset by rst_n starts a new run directory, seg<N> under the first one,
  // because the input file format starts at the first cycle after rst_n.
  function string next_segment();
    string path;
    segment++;
    path = $sformatf("%s/seg%0d", dir, segment);
    void'($system({"mkdir -p ", path}));
    open(path);
    return path;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock cycle of input
  // ---------------------------------------------------------------------------
  function void write_apb(logic [dl_pkg::PADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb);
    if (input_fd != 0) $fwrite(input_fd, "W %h %h %h\n", addr, data, strb);
  endfunction

  function void cycle(logic valid, logic [dl_pkg::IN_DATA_W-1:0] data, logic ready);
    if (input_fd == 0) return;
    if (valid) $fwrite(input_fd, "I %h\n", data);
    else $fwrite(input_fd, "G\n");
    if (first_line || ready != last_ready) $fwrite(input_fd, "T %0d\n", ready);
    last_ready = ready;
    first_line = 0;
    lines++;
  endfunction

  function void marker(string text);
    if (input_fd != 0) $fwrite(input_fd, "X %s\n", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  function void beat(logic [dl_pkg::SYMBOLS*dl_pkg::SLOT_W-1:0] data,
                     logic [dl_pkg::SYMBOLS-1:0] keep, logic last,
                     logic [dl_pkg::TUSER_W-1:0] user);
    if (beats_fd != 0) $fwrite(beats_fd, "%h %h %0d %h\n", data, keep, last, user);
  endfunction

  function void snapshot(logic [dl_pkg::SEQ_W-1:0] seq, dl_pkg::taps_t taps);
    if (snap_fd != 0) $fwrite(snap_fd, "%h %h\n", seq, taps);
  endfunction
endclass
