module vp_dmtd_pair #(
    parameter integer PHASE_W     = 14,
    parameter integer EXT_CHANNEL = 0
) (
    clk_i,
    rst_n_i,
    ref_edge_i,
    ref_tag_i,
    ref_period_i,
    edge_i,
    tag_i,
    period_i,
    age_i,
    avg_valid_o,
    avg_phase_o,
    avg_clear_o,
    sample_o,
    sample_ok_o,
    sample_phase_o,
    sample_period_o,
    sample_slip_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_n_i;
  input wire ref_edge_i;
  input wire [VP_TAG_W-1:0] ref_tag_i;
  input wire [VP_PER_W-1:0] ref_period_i;
  input wire edge_i;
  input wire [VP_TAG_W-1:0] tag_i;
  input wire [VP_PER_W-1:0] period_i;
  input wire [VP_PER_W-1:0] age_i;
  output wire avg_valid_o;
  output wire [PHASE_W-1:0] avg_phase_o;
  output wire avg_clear_o;
  output wire sample_o;
  output wire sample_ok_o;
  output wire [PHASE_W-1:0] sample_phase_o;
  output wire [VP_PER_W-1:0] sample_period_o;
  output wire sample_slip_o;

  localparam integer EXP_W = VP_PER_W + 3;
  localparam [VP_PER_W-1:0] PER_ONES = {VP_PER_W{1'b1}};

  // last ref edge
  reg                 ref_seen_r;
  reg  [VP_TAG_W-1:0] ref_tag_r;
  reg  [VP_PER_W-1:0] ref_period_r;

  // edge waiting for the next ref edge
  reg                 wait_r;
  reg                 wait_noref_r;
  reg  [VP_TAG_W-1:0] wait_tag_r;
  reg  [VP_TAG_W-1:0] wait_dist_r;
  reg  [VP_PER_W-1:0] wait_period_r;

  wire [VP_TAG_W-1:0] half_period;
  wire [VP_TAG_W-1:0] new_dist;
  wire                immediate;
  wire                cand_wait;
  wire                cand_noref;
  wire [VP_TAG_W-1:0] cand_tag;
  wire [VP_TAG_W-1:0] cand_dist;
  wire [VP_PER_W-1:0] cand_period;
  wire [VP_TAG_W-1:0] next_dist;
  wire [ PHASE_W-1:0] back_phase;
  wire                use_next;
  wire                resolve;
  wire                pair_d;
  wire [ PHASE_W-1:0] pair_phase_d;
  wire [VP_PER_W-1:0] pair_period_d;

  // expected period of this channel
  wire [   EXP_W-1:0] ref_period_ext;
  wire [   EXP_W-1:0] expect_d;
  wire [   EXP_W-1:0] expect_lo_d;
  wire [   EXP_W-1:0] expect_hi_d;

  // paired edge stage
  reg                 pair_r;
  reg  [ PHASE_W-1:0] pair_phase_r;
  reg  [VP_PER_W-1:0] pair_period_r;
  reg                 emit_r;
  reg                 expect_bad_r;
  reg  [   EXP_W-1:0] expect_lo_r;
  reg  [   EXP_W-1:0] expect_hi_r;

  // per-sample accumulation
  wire                period_bad;
  wire                edge_slip;
  wire                ok_now;
  wire                missing;
  reg                 acc_ok_r;
  reg                 acc_slip_r;
  reg  [ PHASE_W-1:0] last_phase_r;
  reg  [VP_PER_W-1:0] last_period_r;

  reg                 avg_valid_r;
  reg  [ PHASE_W-1:0] avg_phase_r;
  reg                 avg_clear_r;
  reg                 sample_r;
  reg                 sample_ok_r;
  reg  [ PHASE_W-1:0] sample_phase_r;
  reg  [VP_PER_W-1:0] sample_period_r;
  reg                 sample_slip_r;

  // pair with the last ref edge or wait for the next
  assign half_period = {1'b0, ref_period_r[VP_PER_W-1:1]};
  assign new_dist = tag_i - ref_tag_r;
  assign immediate = edge_i && ref_seen_r && ($signed(new_dist) <= $signed(half_period));

  assign cand_wait = edge_i ? !immediate : wait_r;
  assign cand_noref = edge_i ? !ref_seen_r : wait_noref_r;
  assign cand_tag = edge_i ? tag_i : wait_tag_r;
  assign cand_dist = edge_i ? new_dist : wait_dist_r;
  assign cand_period = edge_i ? period_i : wait_period_r;

  assign next_dist = ref_tag_i - cand_tag;
  assign back_phase = cand_tag[PHASE_W-1:0] - ref_tag_i[PHASE_W-1:0];
  assign use_next = cand_noref || ($signed(next_dist) < $signed(cand_dist));
  assign resolve = ref_edge_i && cand_wait;

  assign pair_d = immediate || resolve;
  assign pair_phase_d  = immediate ? new_dist[PHASE_W-1:0] :
      (use_next ? back_phase : cand_dist[PHASE_W-1:0]);
  assign pair_period_d = immediate ? period_i : cand_period;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ref_seen_r    <= 1'b0;
      ref_tag_r     <= {VP_TAG_W{1'b0}};
      ref_period_r  <= PER_ONES;
      wait_r        <= 1'b0;
      wait_noref_r  <= 1'b0;
      wait_tag_r    <= {VP_TAG_W{1'b0}};
      wait_dist_r   <= {VP_TAG_W{1'b0}};
      wait_period_r <= {VP_PER_W{1'b0}};
    end else begin
      if (ref_edge_i) begin
        ref_seen_r   <= 1'b1;
        ref_tag_r    <= ref_tag_i;
        ref_period_r <= ref_period_i;
      end
      wait_r <= cand_wait && !ref_edge_i;
      if (edge_i && !immediate) begin
        wait_noref_r  <= !ref_seen_r;
        wait_tag_r    <= tag_i;
        wait_dist_r   <= new_dist;
        wait_period_r <= period_i;
      end
    end
  end

  // expected period and its 1/8 tolerance
  assign ref_period_ext = {3'b000, ref_period_r};

  generate
    if (EXT_CHANNEL != 0) begin : g_expect_ext
      // 10 MHz beat is 6.25 ref beats
      assign expect_d = (ref_period_ext << 2) + (ref_period_ext << 1) + (ref_period_ext >> 2);
    end else begin : g_expect_rx
      assign expect_d = ref_period_ext;
    end
  endgenerate

  assign expect_lo_d = expect_d - (expect_d >> 3);
  assign expect_hi_d = expect_d + (expect_d >> 3);

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pair_r        <= 1'b0;
      pair_phase_r  <= {PHASE_W{1'b0}};
      pair_period_r <= {VP_PER_W{1'b0}};
      emit_r        <= 1'b0;
      expect_bad_r  <= 1'b1;
      expect_lo_r   <= {EXP_W{1'b0}};
      expect_hi_r   <= {EXP_W{1'b0}};
    end else begin
      pair_r       <= pair_d;
      emit_r       <= ref_edge_i;
      expect_bad_r <= (ref_period_r == PER_ONES);
      expect_lo_r  <= expect_lo_d;
      expect_hi_r  <= expect_hi_d;
      if (pair_d) begin
        pair_phase_r  <= pair_phase_d;
        pair_period_r <= pair_period_d;
      end
    end
  end

  // slip checks
  assign period_bad = expect_bad_r || (pair_period_r == PER_ONES) ||
      ({3'b000, pair_period_r} < expect_lo_r) || ({3'b000, pair_period_r} > expect_hi_r);
  assign edge_slip = pair_r && period_bad;
  assign ok_now = acc_ok_r || pair_r;
  assign missing = !ok_now && !expect_bad_r && ({3'b000, age_i} > expect_hi_r);

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      acc_ok_r        <= 1'b0;
      acc_slip_r      <= 1'b0;
      last_phase_r    <= {PHASE_W{1'b0}};
      last_period_r   <= {VP_PER_W{1'b0}};
      avg_valid_r     <= 1'b0;
      avg_phase_r     <= {PHASE_W{1'b0}};
      avg_clear_r     <= 1'b0;
      sample_r        <= 1'b0;
      sample_ok_r     <= 1'b0;
      sample_phase_r  <= {PHASE_W{1'b0}};
      sample_period_r <= {VP_PER_W{1'b0}};
      sample_slip_r   <= 1'b0;
    end else begin
      avg_valid_r <= pair_r && !period_bad;
      avg_clear_r <= edge_slip || (emit_r && missing);
      sample_r    <= emit_r;
      if (pair_r) begin
        avg_phase_r   <= pair_phase_r;
        last_phase_r  <= pair_phase_r;
        last_period_r <= pair_period_r;
      end

      if (emit_r) begin
        sample_ok_r     <= ok_now;
        sample_phase_r  <= pair_r ? pair_phase_r : last_phase_r;
        sample_period_r <= pair_r ? pair_period_r : last_period_r;
        sample_slip_r   <= acc_slip_r || edge_slip || missing;
        acc_ok_r        <= 1'b0;
        acc_slip_r      <= 1'b0;
      end else begin
        acc_ok_r   <= ok_now;
        acc_slip_r <= acc_slip_r || edge_slip;
      end
    end
  end

  assign avg_valid_o     = avg_valid_r;
  assign avg_phase_o     = avg_phase_r;
  assign avg_clear_o     = avg_clear_r;
  assign sample_o        = sample_r;
  assign sample_ok_o     = sample_ok_r;
  assign sample_phase_o  = sample_phase_r;
  assign sample_period_o = sample_period_r;
  assign sample_slip_o   = sample_slip_r;

endmodule
