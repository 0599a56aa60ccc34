`timescale 1ps / 1fs

module vp_ext_ref #(
    parameter real    PPM         = 0.0,
    parameter real    JITTER_PS   = 0.0,
    parameter real    START_PS    = 0.0,
    parameter longint PPS_CYCLES  = 10_000_000,
    parameter longint PPS_WIDTH   = 1_000_000,
    parameter real    PPS_SKEW_PS = 0.0,
    parameter integer SEED        = 1
) (
    output logic clk_10m_o,
    output logic pps_o
);

  import vp_plant_pkg::*;

  localparam real PERIOD_PS = 100000.0;

  real    drift_ppm = 0.0;
  bit     enable = 1'b1;
  longint cycles;
  longint pps_count;

  integer seed;
  longint ideal_int;
  real    ideal_frac;

  function automatic longint jitter_fs();
    if (JITTER_PS <= 0.0) return 0;
    return longint'($dist_normal(seed, 0, integer'(JITTER_PS * 1000.0)));
  endfunction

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

  // move every later edge, the pps with them
  task automatic shift(input real delta_ps);
    advance(delta_ps * 1000.0);
  endtask

  initial begin
    real    half_fs;
    longint edge_fs;
    seed = plant_seed(SEED);
    cycles = 0;
    pps_count = 0;
    clk_10m_o = 1'b0;
    pps_o = 1'b0;
    ideal_int = longint'($floor(START_PS * 1000.0));
    ideal_frac = START_PS * 1000.0 - $floor(START_PS * 1000.0);
    forever begin
      half_fs = PERIOD_PS * 1000.0 / (1.0 + (PPM + drift_ppm) * 1.0e-6) / 2.0;

      edge_fs = ideal_int + longint'(ideal_frac + 0.5) + jitter_fs();
      wait_until_fs(edge_fs);
      clk_10m_o = enable;
      if (cycles % PPS_CYCLES == 0) begin
        fork
          begin
            wait_fs(longint'(PPS_SKEW_PS * 1000.0));
            pps_o = enable;
            if (enable) pps_count = pps_count + 1;
          end
        join_none
      end else if (cycles % PPS_CYCLES == PPS_WIDTH % PPS_CYCLES) begin
        pps_o = 1'b0;
      end
      cycles = cycles + 1;
      advance(half_fs);

      edge_fs = ideal_int + longint'(ideal_frac + 0.5) + jitter_fs();
      wait_until_fs(edge_fs);
      clk_10m_o = 1'b0;
      advance(half_fs);
    end
  end

endmodule
