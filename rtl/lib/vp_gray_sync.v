module vp_gray_sync #(
    parameter integer WIDTH     = 4,
    parameter integer PAYLOAD_W = 1
) (
    // source: one count per event
    input  wire                 src_clk_i,
    input  wire                 src_rst_n_i,
    input  wire                 src_clear_i,
    input  wire                 src_event_i,
    input  wire [PAYLOAD_W-1:0] src_payload_i,
    output wire [    WIDTH-1:0] src_count_o,

    // destination: captures on both clock edges
    input  wire                 dst_clk_i,
    input  wire                 dst_rst_n_i,
    output wire [    WIDTH-1:0] dst_rise_count_o,
    output wire [    WIDTH-1:0] dst_fall_count_o,
    input  wire [    WIDTH-1:0] dst_index_i,
    output wire [PAYLOAD_W-1:0] dst_payload_o
);

  localparam integer ENTRIES = 1 << WIDTH;

  function automatic [WIDTH-1:0] to_gray;
    input [WIDTH-1:0] value;
    begin
      to_gray = value ^ (value >> 1);
    end
  endfunction

  function automatic [WIDTH-1:0] to_binary;
    input [WIDTH-1:0] gray;
    integer bit_index;
    begin
      to_binary[WIDTH-1] = gray[WIDTH-1];
      for (bit_index = WIDTH - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        to_binary[bit_index] = to_binary[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  reg     [    WIDTH-1:0] src_bin_r;
  reg     [    WIDTH-1:0] src_gray_r;
  reg     [PAYLOAD_W-1:0] payload_r     [0:ENTRIES-1];
  wire    [    WIDTH-1:0] rise_sync;
  reg     [    WIDTH-1:0] rise_gray_r;
  reg     [    WIDTH-1:0] fall_meta_r;
  reg     [    WIDTH-1:0] fall_sync_r;
  reg     [    WIDTH-1:0] fall_retime_r;
  reg     [    WIDTH-1:0] fall_gray_r;
  integer                 entry;

  // source counter and payload per count
  always @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      src_bin_r  <= {WIDTH{1'b0}};
      src_gray_r <= {WIDTH{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        payload_r[entry] <= {PAYLOAD_W{1'b0}};
      end
    end else if (src_clear_i) begin
      src_bin_r  <= {WIDTH{1'b0}};
      src_gray_r <= {WIDTH{1'b0}};
    end else if (src_event_i) begin
      src_bin_r            <= src_bin_r + 1'b1;
      src_gray_r           <= to_gray(src_bin_r + 1'b1);
      payload_r[src_bin_r] <= src_payload_i;
    end
  end

  assign src_count_o = src_bin_r;

  // rising-edge capture, one stage behind the fifo ready flag
  vp_sync2 #(
      .WIDTH(WIDTH)
  ) u_rise_sync (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n_i),
      .data_i (src_gray_r),
      .data_o (rise_sync)
  );

  always @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      rise_gray_r <= {WIDTH{1'b0}};
    end else begin
      rise_gray_r <= rise_sync;
    end
  end

  // falling-edge capture, retimed to the rising edge
  always @(negedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      fall_meta_r <= {WIDTH{1'b0}};
      fall_sync_r <= {WIDTH{1'b0}};
    end else begin
      fall_meta_r <= src_gray_r;
      fall_sync_r <= fall_meta_r;
    end
  end

  always @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      fall_retime_r <= {WIDTH{1'b0}};
      fall_gray_r   <= {WIDTH{1'b0}};
    end else begin
      fall_retime_r <= fall_sync_r;
      fall_gray_r   <= fall_retime_r;
    end
  end

  assign dst_rise_count_o = to_binary(rise_gray_r);
  assign dst_fall_count_o = to_binary(fall_gray_r);

  // the entry for a count is written at the same source edge as the count
  // itself and is read only after the count has crossed, so it is stable.
  assign dst_payload_o    = payload_r[dst_index_i];

endmodule
