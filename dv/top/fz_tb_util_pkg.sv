package fz_tb_util_pkg;

  class fz_checker;
    string name;
    int passed;
    int failed;
    int print_limit = 50;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
        return;
      end
      failed++;
      if (failed <= print_limit) $error("%s: check failed: %s", name, what);
    endfunction

    function void note(string what);
      $display("%s: %s", name, what);
    endfunction

    // decodes pcap files with tshark through the project's checker; a failure to run fails
    function void pcap_check(string arguments, bit expect_reject = 0);
      int status = $system({"python3 scripts/check_pcap.py ", arguments});
      if (expect_reject) check(status != 0, {"pcap check rejects frames made faulty on purpose: ", arguments});
      else check(status == 0, {"pcap files decode clean: ", arguments});
    endfunction

    function void finish();
      if (failed != 0) $fatal(1, "%s: %0d checks failed, %0d passed", name, failed, passed);
      if (passed == 0) $fatal(1, "%s: no checks ran", name);
      $display("%s: %0d checks passed", name, passed);
      $finish;
    endfunction
  endclass

  // wall-clock seconds, for the speed figures that long benches report
  function automatic real wall_seconds(string folder);
    int handle;
    real now = 0.0;
    string path = {folder, "/clock"};
    void'($system({"date +%s.%N > ", path}));
    handle = $fopen(path, "r");
    if (handle != 0) begin
      void'($fscanf(handle, "%f", now));
      $fclose(handle);
    end
    return now;
  endfunction

endpackage
