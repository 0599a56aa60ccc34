package vp_plant_pkg;
  // a real delay in ps can land a femtosecond off, so the plant models keep
  // time and wait in whole femtoseconds here
  timeunit 1fs; timeprecision 1fs;

  function automatic longint now_fs();
    return $time;
  endfunction

  task automatic wait_fs(input longint delay);
    if (delay > 0) #(delay);
  endtask

  // every model draws from its own seed, moved by the run's +seed
  function automatic integer plant_seed(input integer base);
    integer run_seed;
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
    return base + 7919 * run_seed;
  endfunction

  // $time is unsigned, so compare as signed to let a jittered edge fall before zero
  task automatic wait_until_fs(input longint when);
    longint now;
    now = longint'($time);
    if (when > now) #(when - now);
  endtask
endpackage
