module hold_xfer_prove (
    input logic       src_clk_i,
    input logic       src_rst_n_i,
    input logic       src_valid_i,
    input logic [2:0] src_data_i,
    input logic       dst_clk_i,
    input logic       dst_rst_n_i
);

  localparam int WIDTH = 3;

  logic             src_ready_o;
  logic             src_up_o;
  logic             dst_valid_o;
  logic [WIDTH-1:0] dst_data_o;
  logic             dst_up_o;

  vp_hold_xfer #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_n_i(src_rst_n_i),
      .src_valid_i(src_valid_i),
      .src_data_i (src_data_i),
      .src_ready_o(src_ready_o),
      .src_up_o   (src_up_o),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_n_i(dst_rst_n_i),
      .dst_valid_o(dst_valid_o),
      .dst_data_o (dst_data_o),
      .dst_up_o   (dst_up_o)
  );

  // both sides start in reset, the clocks are free
  logic src_started = 1'b0;
  logic dst_started = 1'b0;
  logic started;
  always_ff @(posedge src_clk_i) src_started <= 1'b1;
  always_ff @(posedge dst_clk_i) dst_started <= 1'b1;
  assign started = src_started && dst_started;
  always_comb begin
    if (!src_started) assume (!src_rst_n_i);
    if (!dst_started) assume (!dst_rst_n_i);
  end

  // either reset flushes both sides
  logic both_rst_n;
  assign both_rst_n = src_rst_n_i && dst_rst_n_i;

  // requests accepted and deliveries seen, with the data of each request by
  // its position
  logic [      1:0] sent;
  logic [      1:0] delivered;
  logic [WIDTH-1:0] sent_data  [0:1];
  logic [      1:0] open_count;
  logic [      1:0] waiting;
  logic             accept;
  assign accept     = src_valid_i && src_ready_o;
  assign open_count = sent - delivered;
  assign waiting    = open_count - dst_valid_o;

  always_ff @(posedge src_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      sent         <= '0;
      sent_data[0] <= '0;
      sent_data[1] <= '0;
    end else if (accept) begin
      sent               <= sent + 1'b1;
      sent_data[sent[0]] <= src_data_i;
    end
  end

  // a delivery counts once its one-cycle pulse is over
  always_ff @(posedge dst_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      delivered <= '0;
    end else if (dst_valid_o) begin
      delivered <= delivered + 1'b1;
    end
  end

  always_comb begin
    if (started) begin
      // one delivery per request, and no request while one is still crossing
      assert (waiting <= 2'd1);
      assert (!dst_valid_o || open_count != 2'd0);
      assert (!(accept && waiting != 2'd0));

      // the delivered word is the requested one, held still while it crosses
      assert (!dst_valid_o || dst_data_o == sent_data[delivered[0]]);
      assert (waiting == 2'd0 || u_dut.hold_r == sent_data[!sent[0]]);
    end
  end

  // reachability
  always_comb begin
    if (started) begin
      cover (dst_valid_o && delivered == 2'd1 && dst_data_o == 3'd5);
    end
  end

endmodule
