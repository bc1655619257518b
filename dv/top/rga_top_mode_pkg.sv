// Mode records of every encoder, written once for the reference checker
package rga_top_mode_pkg;

  string records[$];
  bit written = 1'b0;

  function automatic void add_record(string text);
    records.push_back(text);
  endfunction

  // A reset brings an init with it, so earlier evictions no longer name
  // any stored page
  function automatic void clear_records();
    records.delete();
  endfunction

  function automatic void write_records();
    string  run_name;
    integer fd;
    if (written) return;
    written = 1'b1;
    if (!$value$plusargs("DUMP=%s", run_name)) begin
      if (!$value$plusargs("TEST=%s", run_name)) run_name = "top_write_read";
    end
    fd = $fopen($sformatf("%s.trace_modes", run_name), "w");
    if (fd == 0) begin
      $display("FAIL: cannot open %s.trace_modes", run_name);
      return;
    end
    $fwrite(fd, "# mode records of every eviction since the last reset\n");
    foreach (records[i]) $fwrite(fd, "%s\n", records[i]);
    $fclose(fd);
  endfunction

endpackage
