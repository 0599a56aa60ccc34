module vp_servo_ext #(
    parameter integer VP_DMTD_LOG2 = 14
) (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    // pps capture and 10 MHz level pattern
    input wire        ext_pps_valid_i,
    input wire [29:0] ext_pps_ns_i,
    input wire [15:0] ext_pps_frac_i,
    input wire [29:0] tod_ns_i,
    input wire [24:0] ext10_pattern_i,
    input wire        ext10_valid_i,
    input wire        tod_stepped_i,

    // update control
    input wire                    smp_valid_i,
    input wire                    sample_i,
    input wire [VP_DMTD_LOG2-3:0] smp_ext_fine_i,
    input wire                    align_i,
    input wire                    init_i,

    // results
    output wire                    pps_ok_o,
    output wire                    pps_centred_o,
    output wire [VP_DMTD_LOG2-1:0] ext_sp_o,
    output wire [VP_DMTD_LOG2-1:0] ext_pos_o,
    output wire [            47:0] step_sub_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer FINE_W = LOG2 - 2;
  localparam integer SLOTS = 25;
  localparam integer SLOT_W = 5;
  localparam integer DIST_W = 11;
  localparam [DIST_W-1:0] DIST_BIAS = 11'd500;
  localparam [DIST_W-1:0] DIST_LIMIT = 11'd1500;
  localparam [VP_NS_W-1:0] WINDOW_NS = 30'd416;
  localparam [VP_NS_W-1:0] HALF_SECOND_NS_DIST = 30'd500000000;
  localparam [DIST_W-1:0] EDGE_LATE_NS = 11'd18;
  localparam [DIST_W-1:0] PERIOD_10M_NS = 11'd100;
  localparam [1:0] CENTRED_QUARTER = 2'd2;
  localparam [LOG2-1:0] HALF_CYCLE = {1'b1, {(LOG2 - 1) {1'b0}}};
  localparam [LOG2-1:0] RAMP_STEP = 1 << (LOG2 - 6);
  localparam [VP_NS_W-1:0] PPS_CENTRE_NS = 30'd8;
  localparam [VP_NS_W-1:0] HALF_SECOND_NS = 30'd500000000;
  localparam [VP_NS_W+VP_FRAC_W-1:0] ONE_SECOND_SUB = {VP_NS_PER_SEC, {VP_FRAC_W{1'b0}}};

  // expected level of pattern bit j for slot s, and the bit that sees the edge
  function automatic [SLOTS-1:0] slot_level(input integer slot);
    integer j;
    begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        slot_level[j] = ((4 * j - slot + 100) % SLOTS) <= 12;
      end
    end
  endfunction

  function automatic [SLOTS-1:0] slot_care(input integer slot);
    integer j;
    begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        slot_care[j] = ((4 * j - slot + 100) % SLOTS) != 0;
      end
    end
  endfunction

  reg                             stepped_prev_r;
  reg                             pps_seen_r;
  reg     [          VP_NS_W-1:0] pps_ns_r;
  reg     [        VP_FRAC_W-1:0] pps_frac_r;
  reg                             pend_r;
  reg     [          VP_NS_W-1:0] pend_ns_r;
  reg     [        VP_FRAC_W-1:0] pend_frac_r;
  reg     [            SLOTS-1:0] pend_pattern_r;
  reg     [            SLOTS-1:0] match_r;
  reg                             cur_r;
  reg     [          VP_NS_W-1:0] x_ns_r;
  reg     [        VP_FRAC_W-1:0] x_frac_r;
  reg                             pps_ok_r;
  reg     [          VP_NS_W-1:0] pend_window_ns_r;
  reg     [           DIST_W-1:0] dist_r;
  reg                             dist_ok_r;
  reg     [                  1:0] quarter_r;
  reg     [          VP_NS_W-1:0] window_gap;
  reg     [           DIST_W-1:0] edge_dist;
  reg     [           DIST_W-1:0] edge_offset;
  reg     [           DIST_W-1:0] bound;
  integer                         hundred;
  reg     [         VP_SUB_W-1:0] step_sub_r;
  reg     [           FINE_W-1:0] prev_r;
  reg     [             LOG2-1:0] ext_pos_r;
  reg     [             LOG2-1:0] ext_sp_r;

  reg     [            SLOTS-1:0] match;
  reg     [           SLOT_W-1:0] slot;
  reg                             unique_match;
  wire    [           FINE_W-1:0] fine_delta;
  wire    [             LOG2-1:0] fine_now;
  wire    [             LOG2-1:0] sp_distance;
  wire    [VP_NS_W+VP_FRAC_W-1:0] x_sub;
  wire                            stamp_valid;

  integer                         s;

  // drop a stamp that pulses with tod_stepped or one cycle later, because it
  // was taken before the new time showed
  assign stamp_valid = ext_pps_valid_i && !tod_stepped_i && !stepped_prev_r;

  // capture: the pps timestamp, completed by the following pattern
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      stepped_prev_r   <= 1'b0;
      pps_seen_r       <= 1'b0;
      pps_ns_r         <= {VP_NS_W{1'b0}};
      pps_frac_r       <= {VP_FRAC_W{1'b0}};
      pend_r           <= 1'b0;
      pend_ns_r        <= {VP_NS_W{1'b0}};
      pend_window_ns_r <= {VP_NS_W{1'b0}};
      pend_frac_r      <= {VP_FRAC_W{1'b0}};
      pend_pattern_r   <= {SLOTS{1'b0}};
    end else begin
      stepped_prev_r <= tod_stepped_i;

      if (tod_stepped_i) begin
        pps_seen_r <= 1'b0;
      end else if (stamp_valid) begin
        pps_seen_r <= 1'b1;
        pps_ns_r   <= ext_pps_ns_i;
        pps_frac_r <= ext_pps_frac_i;
      end else if (ext10_valid_i) begin
        pps_seen_r <= 1'b0;
      end

      if (tod_stepped_i) begin
        pend_r <= 1'b0;
      end else if (ext10_valid_i && pps_seen_r) begin
        pend_r           <= 1'b1;
        pend_ns_r        <= pps_ns_r;
        pend_window_ns_r <= tod_ns_i;
        pend_frac_r      <= pps_frac_r;
        pend_pattern_r   <= ext10_pattern_i;
      end else if (smp_valid_i) begin
        pend_r <= 1'b0;
      end
    end
  end

  // slot decode, exactly one slot must agree on every bit with margin
  always @(*) begin
    match = {SLOTS{1'b0}};
    slot  = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      match[s] = ((pend_pattern_r ^ slot_level(s)) & slot_care(s)) == {SLOTS{1'b0}};
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (match_r[s]) begin
        slot = s[SLOT_W-1:0];
      end
    end
    unique_match = (match_r != {SLOTS{1'b0}}) && ((match_r & (match_r - 1'b1)) == {SLOTS{1'b0}});
  end

  // distance from the pps stamp to the window start, biased by 500 ns
  always @(*) begin
    window_gap = pend_window_ns_r + (VP_NS_PER_SEC - WINDOW_NS) - pend_ns_r;
    if (window_gap >= VP_NS_PER_SEC) begin
      window_gap = window_gap - VP_NS_PER_SEC;
    end
    if (window_gap >= HALF_SECOND_NS_DIST) begin
      window_gap = window_gap + {{(VP_NS_W - DIST_W) {1'b0}}, DIST_BIAS} - VP_NS_PER_SEC;
    end else begin
      window_gap = window_gap + {{(VP_NS_W - DIST_W) {1'b0}}, DIST_BIAS};
    end
  end

  // offset of the pps edge after the stamped ref edge, modulo 100 ns
  always @(*) begin
    edge_dist   = dist_r + {{(DIST_W - SLOT_W - 2) {1'b0}}, slot, 2'b00};
    edge_offset = edge_dist;
    for (hundred = 1; hundred < 20; hundred = hundred + 1) begin
      bound = hundred[DIST_W-1:0] * PERIOD_10M_NS;
      if (edge_dist >= bound) begin
        edge_offset = edge_dist - bound;
      end
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      match_r    <= {SLOTS{1'b0}};
      cur_r      <= 1'b0;
      dist_r     <= {DIST_W{1'b0}};
      dist_ok_r  <= 1'b0;
      x_ns_r     <= {VP_NS_W{1'b0}};
      x_frac_r   <= {VP_FRAC_W{1'b0}};
      pps_ok_r   <= 1'b0;
      quarter_r  <= 2'd0;
      step_sub_r <= {VP_SUB_W{1'b0}};
    end else begin
      if (smp_valid_i) begin
        match_r <= match;
        cur_r <= pend_r && !tod_stepped_i;
        dist_r <= window_gap[DIST_W-1:0];
        dist_ok_r <= window_gap <= {{(VP_NS_W - DIST_W) {1'b0}}, DIST_LIMIT};
        x_ns_r    <= (pend_ns_r < VP_NS_PER_SEC - PPS_CENTRE_NS) ? pend_ns_r + PPS_CENTRE_NS :
                     pend_ns_r + PPS_CENTRE_NS - VP_NS_PER_SEC;
        x_frac_r <= pend_frac_r;
      end
      pps_ok_r <= cur_r && unique_match && dist_ok_r && edge_offset <= EDGE_LATE_NS;
      quarter_r <= edge_offset[3:2] + {1'b0, edge_offset[1]};

      // the second goes onto the pps edge, 8 ns after the stamped ref edge
      step_sub_r <= (x_ns_r < HALF_SECOND_NS) ?
          -{{(VP_SUB_W - VP_NS_W - VP_FRAC_W) {1'b0}}, x_sub} :
          {{(VP_SUB_W - VP_NS_W - VP_FRAC_W) {1'b0}}, ONE_SECOND_SUB - x_sub};
    end
  end

  assign x_sub = {x_ns_r, x_frac_r};

  assign fine_delta = smp_ext_fine_i - prev_r;
  assign fine_now = {{2{prev_r[FINE_W-1]}}, prev_r};
  assign sp_distance = HALF_CYCLE - ext_sp_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      prev_r    <= {FINE_W{1'b0}};
      ext_pos_r <= {LOG2{1'b0}};
      ext_sp_r  <= {LOG2{1'b0}};
    end else begin
      if (init_i) begin
        ext_sp_r  <= {quarter_r, {FINE_W{1'b0}}};
        ext_pos_r <= {quarter_r, {FINE_W{1'b0}}} + fine_now;
      end else if (sample_i) begin
        prev_r <= smp_ext_fine_i;
        if (align_i) begin
          ext_pos_r <= ext_pos_r + {{2{fine_delta[FINE_W-1]}}, fine_delta};
          if (ext_sp_r != HALF_CYCLE) begin
            ext_sp_r <= (sp_distance <= HALF_CYCLE) ? ext_sp_r + RAMP_STEP : ext_sp_r - RAMP_STEP;
          end
        end
      end
    end
  end

  assign pps_ok_o      = pps_ok_r;
  assign pps_centred_o = pps_ok_r && quarter_r == CENTRED_QUARTER;
  assign ext_sp_o      = ext_sp_r;
  assign ext_pos_o     = ext_pos_r;
  assign step_sub_o    = step_sub_r;

endmodule
