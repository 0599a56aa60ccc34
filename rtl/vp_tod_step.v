module vp_tod_step (
    clk_ref_i,
    rst_ref_n_i,
    srv_step_req_i,
    srv_step_sec_i,
    srv_step_sub_i,
    srv_step_ack_o,
    sw_set_req_i,
    sw_set_sec_i,
    sw_set_ns_i,
    sw_step_req_i,
    sw_step_sec_i,
    sw_step_sub_i,
    apply_o,
    apply_set_o,
    apply_sec_o,
    apply_sec_up_o,
    apply_sub_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUB_W = VP_NS_W + VP_FRAC_W;
  localparam [VP_SUB_W-1:0] SUB_PER_SEC = 48'd65536000000000;
  localparam [VP_SUB_W-1:0] SUB_MAX = SUB_PER_SEC - 48'd1;
  localparam [VP_SUB_W-1:0] SUB_MIN = ~SUB_PER_SEC + 48'd2;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire srv_step_req_i;
  input wire [VP_SEC_W-1:0] srv_step_sec_i;
  input wire [VP_SUB_W-1:0] srv_step_sub_i;
  output wire srv_step_ack_o;
  input wire sw_set_req_i;
  input wire [VP_SEC_W-1:0] sw_set_sec_i;
  input wire [VP_NS_W-1:0] sw_set_ns_i;
  input wire sw_step_req_i;
  input wire [VP_SEC_W-1:0] sw_step_sec_i;
  input wire [VP_SUB_W-1:0] sw_step_sub_i;
  output wire apply_o;
  output wire apply_set_o;
  output wire [VP_SEC_W-1:0] apply_sec_o;
  output wire [VP_SEC_W-1:0] apply_sec_up_o;
  output wire [SUB_W-1:0] apply_sub_o;

  // a step is held as a non-negative sub-second part with the seconds left
  // after borrowing for it, and those seconds plus one, so the running add
  // picks among three sums without an incrementer behind the adder
  function [2*VP_SEC_W+SUB_W-1:0] norm_step;
    input [VP_SEC_W-1:0] sec;
    input [VP_SUB_W-1:0] sub;
    reg             over;
    reg             under;
    reg             negative;
    reg [SUB_W-1:0] sub_pos;
    begin
      negative = sub[VP_SUB_W-1];
      over = !negative && (sub > SUB_MAX);
      under = negative && (sub < SUB_MIN);
      if (over) begin
        sub_pos = SUB_MAX[SUB_W-1:0];
      end else if (under) begin
        sub_pos = {{(SUB_W - 1) {1'b0}}, 1'b1};
      end else if (negative) begin
        sub_pos = sub[SUB_W-1:0] + SUB_PER_SEC[SUB_W-1:0];
      end else begin
        sub_pos = sub[SUB_W-1:0];
      end
      norm_step = {(negative ? sec : sec + 48'd1), (negative ? sec - 48'd1 : sec), sub_pos};
    end
  endfunction

  function [VP_SEC_W+SUB_W-1:0] norm_set;
    input [VP_SEC_W-1:0] sec;
    input [VP_NS_W-1:0] ns;
    begin
      if (ns >= VP_NS_PER_SEC) begin
        norm_set = {sec + 48'd1, ns - VP_NS_PER_SEC, {VP_FRAC_W{1'b0}}};
      end else begin
        norm_set = {sec, ns, {VP_FRAC_W{1'b0}}};
      end
    end
  endfunction

  reg                         set_full_r;
  reg  [        VP_SEC_W-1:0] set_sec_r;
  reg  [           SUB_W-1:0] set_sub_r;
  reg                         step_full_r;
  reg  [        VP_SEC_W-1:0] step_sec_r;
  reg  [        VP_SEC_W-1:0] step_sec_up_r;
  reg  [           SUB_W-1:0] step_sub_r;
  reg                         srv_full_r;
  reg  [        VP_SEC_W-1:0] srv_sec_r;
  reg  [        VP_SEC_W-1:0] srv_sec_up_r;
  reg  [           SUB_W-1:0] srv_sub_r;
  reg                         srv_taken_r;
  reg                         srv_ack_r;

  // arrival order between waiting requests
  reg                         set_before_step_r;
  reg                         set_before_srv_r;
  reg                         step_before_srv_r;

  wire                        set_load;
  wire                        step_load;
  wire                        srv_load;
  wire                        set_sel;
  wire                        step_sel;
  wire                        srv_sel;
  wire                        set_stays;
  wire                        step_stays;
  wire                        srv_stays;
  wire [  VP_SEC_W+SUB_W-1:0] set_norm;
  wire [2*VP_SEC_W+SUB_W-1:0] step_norm;
  wire [2*VP_SEC_W+SUB_W-1:0] srv_norm;

  assign set_load = sw_set_req_i;
  assign step_load = sw_step_req_i;
  assign srv_load = srv_step_req_i && !srv_taken_r;

  assign set_norm = norm_set(sw_set_sec_i, sw_set_ns_i);
  assign step_norm = norm_step(sw_step_sec_i, sw_step_sub_i);
  assign srv_norm = norm_step(srv_step_sec_i, srv_step_sub_i);

  // oldest waiting request wins
  assign set_sel = set_full_r
      && (!step_full_r || set_before_step_r)
      && (!srv_full_r || set_before_srv_r);
  assign step_sel = step_full_r
      && (!set_full_r || !set_before_step_r)
      && (!srv_full_r || step_before_srv_r);
  assign srv_sel = srv_full_r
      && (!set_full_r || !set_before_srv_r)
      && (!step_full_r || !step_before_srv_r);

  assign set_stays = set_full_r && !set_sel;
  assign step_stays = step_full_r && !step_sel;
  assign srv_stays = srv_full_r && !srv_sel;

  // waiting registers
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      set_full_r  <= 1'b0;
      step_full_r <= 1'b0;
      srv_full_r  <= 1'b0;
      srv_taken_r <= 1'b0;
      srv_ack_r   <= 1'b0;
    end else begin
      set_full_r  <= set_load || set_stays;
      step_full_r <= step_load || step_stays;
      srv_full_r  <= srv_load || srv_stays;
      srv_ack_r   <= srv_sel;
      if (srv_load) begin
        srv_taken_r <= 1'b1;
      end else if (srv_ack_r) begin
        srv_taken_r <= 1'b0;
      end
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      set_sec_r <= {VP_SEC_W{1'b0}};
      set_sub_r <= {SUB_W{1'b0}};
      step_sec_r <= {VP_SEC_W{1'b0}};
      step_sec_up_r <= {VP_SEC_W{1'b0}};
      step_sub_r <= {SUB_W{1'b0}};
      srv_sec_r <= {VP_SEC_W{1'b0}};
      srv_sec_up_r <= {VP_SEC_W{1'b0}};
      srv_sub_r <= {SUB_W{1'b0}};
    end else begin
      if (set_load) begin
        {set_sec_r, set_sub_r} <= set_norm;
      end
      if (step_load) begin
        {step_sec_up_r, step_sec_r, step_sub_r} <= step_norm;
      end
      if (srv_load) begin
        {srv_sec_up_r, srv_sec_r, srv_sub_r} <= srv_norm;
      end
    end
  end

  // order bits, written whenever either side of a pair is loaded
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      set_before_step_r <= 1'b1;
      set_before_srv_r  <= 1'b1;
      step_before_srv_r <= 1'b1;
    end else begin
      if (set_load && step_load) begin
        set_before_step_r <= 1'b1;
      end else if (set_load) begin
        set_before_step_r <= !step_stays;
      end else if (step_load) begin
        set_before_step_r <= set_stays;
      end

      if (set_load && srv_load) begin
        set_before_srv_r <= 1'b1;
      end else if (set_load) begin
        set_before_srv_r <= !srv_stays;
      end else if (srv_load) begin
        set_before_srv_r <= set_stays;
      end

      if (step_load && srv_load) begin
        step_before_srv_r <= 1'b1;
      end else if (step_load) begin
        step_before_srv_r <= !srv_stays;
      end else if (srv_load) begin
        step_before_srv_r <= step_stays;
      end
    end
  end

  assign apply_o = set_sel || step_sel || srv_sel;
  assign apply_set_o = set_sel;
  assign apply_sec_o = ({VP_SEC_W{set_sel}} & set_sec_r)
      | ({VP_SEC_W{step_sel}} & step_sec_r)
      | ({VP_SEC_W{srv_sel}} & srv_sec_r);
  // with nothing applied the seconds move by the carry alone
  assign apply_sec_up_o = ({VP_SEC_W{step_sel}} & step_sec_up_r)
      | ({VP_SEC_W{srv_sel}} & srv_sec_up_r)
      | {{(VP_SEC_W - 1) {1'b0}}, !(set_sel || step_sel || srv_sel)};
  assign apply_sub_o = ({SUB_W{set_sel}} & set_sub_r)
      | ({SUB_W{step_sel}} & step_sub_r)
      | ({SUB_W{srv_sel}} & srv_sub_r);
  assign srv_step_ack_o = srv_ack_r;

endmodule
