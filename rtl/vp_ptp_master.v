module vp_ptp_master (
    input wire clk_ref_i,
    input wire rst_ref_n_i,
    input wire rst_por_n_i,

    input wire        active_i,
    input wire [31:0] cfg_sync_interval_i,
    input wire [31:0] cfg_announce_interval_i,
    input wire [31:0] cfg_signal_interval_i,

    input wire       link_up_i,
    input wire [7:0] link_epoch_i,
    input wire [7:0] tod_step_epoch_i,

    input wire        tx_ts_valid_i,
    input wire [ 2:0] tx_ts_tag_i,
    input wire [93:0] tx_ts_i,
    input wire [ 7:0] tx_ts_step_epoch_i,

    // delay_req commit from the parser
    input wire        cmt_i,
    input wire [79:0] frm_src_i,
    input wire [15:0] frm_seq_i,
    input wire [63:0] frm_cf_i,
    input wire [93:0] frm_stamp_i,
    input wire        frm_stamp_coarse_i,
    input wire [ 7:0] frm_stamp_step_i,
    input wire [ 7:0] frm_stamp_link_i,

    output reg  [14:0] drop_o,
    output wire        accept_o,

    // builder
    input wire        fu_start_i,
    input wire        sync_start_i,
    input wire        sig_start_i,
    input wire        ann_start_i,
    input wire [15:0] sync_seq_i,
    input wire        dresp_done_i,

    output wire [ 7:0] master_epoch_o,
    output wire        fu_req_o,
    output reg  [15:0] fu_seq_o,
    output wire [47:0] fu_sec_o,
    output wire [29:0] fu_ns_o,
    output wire [15:0] fu_frac_o,
    output reg  [ 7:0] fu_epoch_o,
    output wire        dresp_req_o,
    output wire [15:0] dresp_seq_o,
    output wire [47:0] dresp_sec_o,
    output wire [29:0] dresp_ns_o,
    output wire [63:0] dresp_cf_o,
    output wire [ 7:0] dresp_epoch_o,
    output wire        dresp_coarse_o,
    output wire [79:0] dresp_port_o,
    output wire        sync_req_o,
    output wire        sig_req_o,
    output wire        ann_req_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  `include "vp_ptp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUEUE_DEPTH = 2;
  localparam integer COUNT_W = 2;
  localparam integer EPOCH_DELAY = 3;

  // master epoch, kept across a ref reset
  reg ref_up_r;
  wire ref_up_sync;
  reg [7:0] epoch_offset_r;
  reg [7:0] epoch_delay_r[0:EPOCH_DELAY-1];
  reg [7:0] epoch_kept_r;
  reg epoch_kept_valid_r;

  wire [7:0] local_epoch = tod_step_epoch_i + link_epoch_i;
  wire [7:0] master_epoch = local_epoch + epoch_offset_r;
  assign master_epoch_o = master_epoch;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      ref_up_r <= 1'b0;
    end else begin
      ref_up_r <= 1'b1;
    end
  end

  vp_sync2 u_ref_up (
      .clk_i  (clk_ref_i),
      .rst_n_i(rst_por_n_i),
      .data_i (ref_up_r),
      .data_o (ref_up_sync)
  );

  // The delay line is one stage longer than the synchronizer on ref_up. A ref
  // reset asserted near a clock edge can then neither half-write the kept
  // epoch nor give it a value sampled after the reset began.
  integer d;

  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      for (d = 0; d < EPOCH_DELAY; d = d + 1) begin
        epoch_delay_r[d] <= 8'd0;
      end
      epoch_kept_r <= 8'd0;
      epoch_kept_valid_r <= 1'b0;
      epoch_offset_r <= 8'd0;
    end else begin
      epoch_delay_r[0] <= master_epoch;
      for (d = 1; d < EPOCH_DELAY; d = d + 1) begin
        epoch_delay_r[d] <= epoch_delay_r[d-1];
      end
      if (ref_up_sync) begin
        epoch_kept_r <= epoch_delay_r[EPOCH_DELAY-1];
        epoch_kept_valid_r <= 1'b1;
      end
      if (!ref_up_r && epoch_kept_valid_r) begin
        epoch_offset_r <= epoch_kept_r + 8'd1 - local_epoch;
      end
    end
  end

  // interval timers
  reg [31:0] sync_count_r;
  reg [31:0] ann_count_r;
  reg [31:0] sig_count_r;
  reg sync_due_r;
  reg ann_due_r;
  reg sig_due_r;

  wire sync_fire = (cfg_sync_interval_i != 32'd0) &&
      ({1'b0, sync_count_r} + 33'd1 >= {1'b0, cfg_sync_interval_i});
  wire ann_fire = (cfg_announce_interval_i != 32'd0) &&
      ({1'b0, ann_count_r} + 33'd1 >= {1'b0, cfg_announce_interval_i});
  wire sig_fire = (cfg_signal_interval_i != 32'd0) &&
      ({1'b0, sig_count_r} + 33'd1 >= {1'b0, cfg_signal_interval_i});

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      sync_count_r <= 32'd0;
      ann_count_r <= 32'd0;
      sig_count_r <= 32'd0;
      sync_due_r <= 1'b0;
      ann_due_r <= 1'b0;
      sig_due_r <= 1'b0;
    end else if (!active_i) begin
      sync_count_r <= 32'd0;
      ann_count_r <= 32'd0;
      sig_count_r <= 32'd0;
      sync_due_r <= 1'b0;
      ann_due_r <= 1'b0;
      sig_due_r <= 1'b0;
    end else begin
      sync_count_r <= sync_fire ? 32'd0 : sync_count_r + 32'd1;
      ann_count_r  <= ann_fire ? 32'd0 : ann_count_r + 32'd1;
      if (sync_fire) begin
        sync_due_r <= 1'b1;
      end else if (sync_start_i) begin
        sync_due_r <= 1'b0;
      end
      if (ann_fire) begin
        ann_due_r <= 1'b1;
      end else if (ann_start_i) begin
        ann_due_r <= 1'b0;
      end

      // a tlv sent for any reason restarts its interval
      if (sig_start_i) begin
        sig_count_r <= 32'd0;
        sig_due_r   <= 1'b0;
      end else begin
        sig_count_r <= sig_fire ? 32'd0 : sig_count_r + 32'd1;
        if (sig_fire) begin
          sig_due_r <= 1'b1;
        end
      end
    end
  end

  // epoch of the last tlv sent
  reg tlv_sent_r;
  reg [7:0] tlv_epoch_r;
  wire tlv_current = tlv_sent_r && (tlv_epoch_r == master_epoch);

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      tlv_sent_r  <= 1'b0;
      tlv_epoch_r <= 8'd0;
    end else if (!active_i) begin
      tlv_sent_r <= 1'b0;
    end else if (sig_start_i) begin
      tlv_sent_r  <= 1'b1;
      tlv_epoch_r <= master_epoch;
    end
  end

  assign sync_req_o = active_i && sync_due_r;
  assign ann_req_o  = active_i && ann_due_r;
  assign sig_req_o  = active_i && link_up_i && (sig_due_r || !tlv_current);

  // follow_up of the last sync
  reg fu_pending_r;
  reg [15:0] sync_sent_seq_r;
  reg [93:0] t1_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      sync_sent_seq_r <= 16'd0;
      fu_pending_r <= 1'b0;
      fu_seq_o <= 16'd0;
      fu_epoch_o <= 8'd0;
      t1_r <= {VP_TS_W{1'b0}};
    end else begin
      if (sync_start_i) begin
        sync_sent_seq_r <= sync_seq_i;
      end
      if (!active_i) begin
        fu_pending_r <= 1'b0;
      end else if (tx_ts_valid_i && (tx_ts_tag_i == VP_TXTAG_SYNC)) begin
        fu_pending_r <= 1'b1;
        fu_seq_o <= sync_sent_seq_r;
        fu_epoch_o <= tx_ts_step_epoch_i + link_epoch_i + epoch_offset_r;
        t1_r <= tx_ts_i;
      end else if (fu_start_i) begin
        fu_pending_r <= 1'b0;
      end
    end
  end

  assign fu_req_o  = active_i && fu_pending_r;
  assign fu_sec_o  = t1_r[VP_TS_W-1:VP_TS_SEC_LSB];
  assign fu_ns_o   = t1_r[VP_TS_SEC_LSB-1:VP_TS_NS_LSB];
  assign fu_frac_o = t1_r[VP_FRAC_W-1:0];

  // known slave
  reg slave_known_r;
  reg [79:0] slave_id_r;

  // delay_resp queue
  reg [COUNT_W-1:0] count_r;
  reg head_r;
  reg [15:0] q_seq_r[0:QUEUE_DEPTH-1];
  reg [47:0] q_sec_r[0:QUEUE_DEPTH-1];
  reg [29:0] q_ns_r[0:QUEUE_DEPTH-1];
  reg [63:0] q_cf_r[0:QUEUE_DEPTH-1];
  reg [7:0] q_epoch_r[0:QUEUE_DEPTH-1];
  reg q_coarse_r[0:QUEUE_DEPTH-1];
  reg [79:0] q_port_r[0:QUEUE_DEPTH-1];

  wire queue_full = count_r == QUEUE_DEPTH[COUNT_W-1:0];
  wire tail = head_r ^ count_r[0];
  wire pop = dresp_done_i && (count_r != {COUNT_W{1'b0}});

  // checks at commit
  wire source_bad = slave_known_r && (frm_src_i != slave_id_r);
  wire epoch_bad = (frm_stamp_step_i != tod_step_epoch_i) || (frm_stamp_link_i != link_epoch_i);

  always @(*) begin
    drop_o = 15'd0;
    if (cmt_i) begin
      if (source_bad) begin
        drop_o[VP_DROP_SOURCE] = 1'b1;
      end else if (epoch_bad) begin
        drop_o[VP_DROP_EPOCH] = 1'b1;
      end else if (queue_full) begin
        drop_o[VP_DROP_QUEUE_FULL] = 1'b1;
      end
    end
  end

  wire push = cmt_i && !source_bad && !epoch_bad && !queue_full;
  assign accept_o = push;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      slave_known_r <= 1'b0;
      slave_id_r <= 80'd0;
    end else if (!active_i || !link_up_i) begin
      slave_known_r <= 1'b0;
    end else if (push) begin
      slave_known_r <= 1'b1;
      slave_id_r <= frm_src_i;
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      count_r <= {COUNT_W{1'b0}};
      head_r  <= 1'b0;
    end else if (!active_i) begin
      count_r <= {COUNT_W{1'b0}};
      head_r  <= 1'b0;
    end else begin
      if (pop) begin
        head_r <= !head_r;
      end
      count_r <= count_r + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  integer i;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        q_seq_r[i] <= 16'd0;
        q_sec_r[i] <= 48'd0;
        q_ns_r[i] <= 30'd0;
        q_cf_r[i] <= 64'd0;
        q_epoch_r[i] <= 8'd0;
        q_coarse_r[i] <= 1'b0;
        q_port_r[i] <= 80'd0;
      end
    end else if (push) begin
      q_seq_r[tail] <= frm_seq_i;
      q_sec_r[tail] <= frm_stamp_i[VP_TS_W-1:VP_TS_SEC_LSB];
      q_ns_r[tail] <= frm_stamp_i[VP_TS_SEC_LSB-1:VP_TS_NS_LSB];
      q_cf_r[tail] <= frm_cf_i - {48'd0, frm_stamp_i[VP_FRAC_W-1:0]};
      q_epoch_r[tail] <= frm_stamp_step_i + frm_stamp_link_i;
      q_coarse_r[tail] <= frm_stamp_coarse_i;
      q_port_r[tail] <= frm_src_i;
    end
  end

  assign dresp_req_o = active_i && link_up_i && tlv_current && (count_r != {COUNT_W{1'b0}});
  assign dresp_seq_o = q_seq_r[head_r];
  assign dresp_sec_o = q_sec_r[head_r];
  assign dresp_ns_o = q_ns_r[head_r];
  assign dresp_cf_o = q_cf_r[head_r];
  assign dresp_epoch_o = q_epoch_r[head_r] + epoch_offset_r;
  assign dresp_coarse_o = q_coarse_r[head_r];
  assign dresp_port_o = q_port_r[head_r];

endmodule
