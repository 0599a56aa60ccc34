module vp_mac_link (
    // rx domain
    input wire       clk_rx_i,
    input wire       rst_rx_n_i,
    input wire       pcs_rx_sync_i,
    input wire [4:0] pcs_rx_bitslide_i,

    // ref domain
    input  wire       clk_ref_i,
    input  wire       rst_ref_n_i,
    input  wire       rx_active_i,
    output wire       link_up_o,
    output wire [7:0] link_epoch_o,
    output wire [4:0] link_bitslide_o,
    output wire       link_rise_o,
    output wire       link_fall_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDLE_W = 4;
  localparam [IDLE_W-1:0] IDLE_LIMIT = {IDLE_W{1'b1}};

  // rx side
  reg                   sync_in_r;
  reg  [VP_SLIDE_W-1:0] slide_in_r;
  reg  [           1:0] level_count_r;
  reg  [           1:0] level_gray_r;
  reg                   level_hold_r;
  reg  [VP_SLIDE_W-1:0] slide_r;
  reg  [           1:0] alive_count_r;

  // ref side
  wire [           1:0] level_gray_sync;
  reg  [           1:0] level_view_r;
  wire                  level_high;
  wire                  alive_sync;
  reg                   alive_prev_r;
  reg  [    IDLE_W-1:0] idle_count_r;
  wire                  rx_alive;
  wire                  link_cond;
  reg                   link_up_r;
  reg  [VP_EPOCH_W-1:0] epoch_r;
  reg  [VP_SLIDE_W-1:0] bitslide_r;
  reg                   rise_r;
  reg                   fall_r;

  // every change of the sync level is counted in Gray code, at most one per
  // two rx cycles, so the ref side sees each change even for a short drop.
  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      sync_in_r     <= 1'b0;
      slide_in_r    <= {VP_SLIDE_W{1'b0}};
      level_count_r <= 2'd0;
      level_gray_r  <= 2'd0;
      level_hold_r  <= 1'b0;
      slide_r       <= {VP_SLIDE_W{1'b0}};
      alive_count_r <= 2'd0;
    end else begin
      sync_in_r     <= pcs_rx_sync_i;
      slide_in_r    <= pcs_rx_bitslide_i;
      alive_count_r <= alive_count_r + 1'b1;

      if (level_hold_r) begin
        level_hold_r <= 1'b0;
      end else if (sync_in_r != level_count_r[0]) begin
        level_count_r <= level_count_r + 1'b1;
        level_gray_r  <= (level_count_r + 1'b1) ^ ((level_count_r + 1'b1) >> 1);
        level_hold_r  <= 1'b1;
        if (sync_in_r) begin
          slide_r <= slide_in_r;
        end
      end
    end
  end

  // level and activity crossings
  vp_sync2 #(
      .WIDTH(2)
  ) u_level_sync (
      .clk_i  (clk_ref_i),
      .rst_n_i(rst_ref_n_i),
      .data_i (level_gray_r),
      .data_o (level_gray_sync)
  );

  vp_sync2 u_alive_sync (
      .clk_i  (clk_ref_i),
      .rst_n_i(rst_ref_n_i),
      .data_i (alive_count_r[1]),
      .data_o (alive_sync)
  );

  // An rx reset clears both bits of the count at once, so a capture can see
  // a level that was never there. The extra stage puts the count one cycle
  // behind the FIFO ready flag, which the same reset clears and which holds
  // the link down by then.
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      level_view_r <= 2'd0;
    end else begin
      level_view_r <= level_gray_sync;
    end
  end

  assign level_high = level_view_r[1] ^ level_view_r[0];

  // rx clock activity monitor
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      alive_prev_r <= 1'b0;
      idle_count_r <= IDLE_LIMIT;
    end else begin
      alive_prev_r <= alive_sync;
      if (alive_sync != alive_prev_r) begin
        idle_count_r <= {IDLE_W{1'b0}};
      end else if (idle_count_r != IDLE_LIMIT) begin
        idle_count_r <= idle_count_r + 1'b1;
      end
    end
  end

  assign rx_alive  = idle_count_r != IDLE_LIMIT;
  assign link_cond = level_high && rx_alive && rx_active_i;

  // the bit slide register changes only with a rise of the sync level, which
  // reaches this side through the level synchronizer and its extra stage at
  // least three cycles later, so it is stable whenever the link comes up.
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      link_up_r  <= 1'b0;
      epoch_r    <= {VP_EPOCH_W{1'b0}};
      bitslide_r <= {VP_SLIDE_W{1'b0}};
      rise_r     <= 1'b0;
      fall_r     <= 1'b0;
    end else begin
      link_up_r <= link_cond;
      rise_r    <= link_cond && !link_up_r;
      fall_r    <= !link_cond && link_up_r;
      if (link_cond && !link_up_r) begin
        epoch_r    <= epoch_r + 1'b1;
        bitslide_r <= slide_r;
      end
    end
  end

  assign link_up_o       = link_up_r;
  assign link_epoch_o    = epoch_r;
  assign link_bitslide_o = bitslide_r;
  assign link_rise_o     = rise_r;
  assign link_fall_o     = fall_r;

endmodule
