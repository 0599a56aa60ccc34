`timescale 1ps / 1fs

module vp_vcxo #(
    parameter real    NOMINAL_HZ = 62.5e6,
    parameter integer RATIO_NUM  = 1,
    parameter integer RATIO_DEN  = 1,
    parameter real    PPM        = 0.0,
    parameter real    PULL_PPM   = 50.0,
    parameter real    JITTER_PS  = 0.0,
    parameter real    START_PS   = 0.0,
    parameter integer SEED       = 1
) (
    input  wire  [15:0] code_i,
    output logic        clk_o
);

  import vp_plant_pkg::*;

  localparam longint FS_PER_S = 64'd1_000_000_000_000_000;

  // offsets a test may change at run time
  real    drift_ppm = 0.0;
  real    jitter_ps = JITTER_PS;

  real    freq_hz;
  longint rise_fs;
  longint edges;

  integer seed;
  longint ideal_int;
  real    ideal_frac;

  function automatic real frequency(input logic [15:0] code);
    real pull;
    pull = PULL_PPM * ($itor(code) - 32768.0) / 32768.0;
    return NOMINAL_HZ * $itor(
        RATIO_NUM
    ) / $itor(
        RATIO_DEN
    ) * (1.0 + (PPM + drift_ppm + pull) * 1.0e-6);
  endfunction

  function automatic longint jitter_fs();
    if (jitter_ps <= 0.0) return 0;
    return longint'($dist_normal(seed, 0, integer'(jitter_ps * 1000.0)));
  endfunction

  // one step of the ideal edge clock, kept as whole fs plus a fraction
  task automatic advance(input real step_fs);
    real whole;
    whole = $floor(step_fs);
    ideal_frac = ideal_frac + (step_fs - whole);
    ideal_int = ideal_int + longint'(whole);
    if (ideal_frac >= 1.0) begin
      ideal_frac = ideal_frac - 1.0;
      ideal_int  = ideal_int + 1;
    end
  endtask

  // move every later edge, for a phase offset set by a test
  task automatic shift(input real delta_ps);
    advance(delta_ps * 1000.0);
  endtask

  initial begin
    real    half_fs;
    longint edge_fs;
    seed = plant_seed(SEED);
    clk_o = 1'b0;
    edges = 0;
    ideal_int = longint'($floor(START_PS * 1000.0));
    ideal_frac = START_PS * 1000.0 - $floor(START_PS * 1000.0);
    forever begin
      freq_hz = frequency(code_i);
      half_fs = $itor(FS_PER_S) / freq_hz / 2.0;

      edge_fs = ideal_int + longint'(ideal_frac + 0.5) + jitter_fs();
      wait_until_fs(edge_fs);
      clk_o   = 1'b1;
      rise_fs = now_fs();
      edges   = edges + 1;
      advance(half_fs);

      edge_fs = ideal_int + longint'(ideal_frac + 0.5) + jitter_fs();
      wait_until_fs(edge_fs);
      clk_o = 1'b0;
      advance(half_fs);
    end
  end

endmodule
