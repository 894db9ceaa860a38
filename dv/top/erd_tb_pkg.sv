// Testbench classes of erd_top: drivers, firmware, monitor, reference model and scoreboard
package erd_tb_pkg;
  import erd_pkg::*;

  // Shared state
  int unsigned error_count;
  longint unsigned cycle;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= 40) $display("[%0d] ERROR %s", cycle, message);
    else if (error_count == 41) $display("[%0d] ERROR further errors not shown", cycle);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  `include "dv/top/erd_tb_stimulus.svh"
  `include "dv/top/erd_tb_driver.svh"
  `include "dv/top/erd_tb_monitor.svh"
  `include "dv/top/erd_tb_model.svh"
  `include "dv/top/erd_tb_scoreboard.svh"
endpackage
