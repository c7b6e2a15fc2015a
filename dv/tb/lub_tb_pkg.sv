package lub_tb_pkg;
  import lub_model_pkg::*;

  longint cycle_count;
  int error_count;
  int frame_ids;

  lub_tod_model bench_tod;

  function automatic longint bench_tod_at(longint cycle);
    return bench_tod == null ? 0 : bench_tod.at(cycle);
  endfunction

  function automatic void fail(string message);
    error_count++;
    $error("%0d: %s", cycle_count, message);
  endfunction

  function automatic int next_frame_id();
    frame_ids++;
    return frame_ids;
  endfunction

  typedef class lub_env;
  typedef class lub_scoreboard;

  `include "lub_frame.svh"
  `include "lub_coverage.svh"
  `include "lub_gate_checker.svh"
  `include "lub_scoreboard.svh"
  `include "lub_ingress_driver.svh"
  `include "lub_mac_merge.svh"
  `include "lub_pause_driver.svh"
  `include "lub_apb_driver.svh"
  `include "lub_sequences.svh"
  `include "lub_env.svh"
  `include "lub_tests.svh"
endpackage
