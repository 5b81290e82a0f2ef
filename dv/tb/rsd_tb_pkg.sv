// Shared testbench error accounting and run parameters.
package rsd_tb_pkg;

  int unsigned error_count = 0;
  int unsigned error_limit = 20;
  longint unsigned cycle = 0;

  function automatic void fail(string who, string msg);
    error_count++;
    if (error_count <= error_limit) $display("ERROR [%0d] %s: %s", cycle, who, msg);
  endfunction

  function automatic void note(string who, string msg);
    $display("INFO  [%0d] %s: %s", cycle, who, msg);
  endfunction

endpackage
