module vp_dmtd_sampler #(
    parameter real META_WINDOW_PS = 20.0
) (
    input  wire clk_i,
    input  wire rst_n_i,
    input  wire clk_data_i,
    output wire sample_o
);

  timeunit 1ps; timeprecision 1fs;

  real half_window;
  realtime last_data_edge;
  bit [63:0] rng;
  reg sample_r;
  reg captured;
  realtime sample_time;

  function automatic bit random_bit();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31];
  endfunction

  initial begin
    real window;
    int unsigned seed;
    window = META_WINDOW_PS;
    void'($value$plusargs("meta_window_ps=%f", window));
    half_window = window / 2.0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = {32'h9E3779B9, seed} ^ 64'(string_hash($sformatf("%m")));
    if (rng == 0) rng = 64'h1;
    last_data_edge = -1.0e9;
  end

  function automatic int unsigned string_hash(string text);
    int unsigned h = 32'h811C9DC5;
    foreach (text[i]) h = (h ^ text[i]) * 32'h01000193;
    return h;
  endfunction

  always @(clk_data_i) last_data_edge = $realtime;

  // a data edge inside the window around the sampling edge gives a random value
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sample_r <= 1'b0;
    end else if (half_window <= 0.0) begin
      sample_r <= clk_data_i;
    end else begin
      captured = clk_data_i;
      sample_time = $realtime;
      #(half_window);
      if (last_data_edge >= sample_time - half_window) sample_r <= random_bit();
      else sample_r <= captured;
    end
  end

  vp_sync2 u_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .data_i (sample_r),
      .data_o (sample_o)
  );

endmodule
