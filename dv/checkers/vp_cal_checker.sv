module vp_cal_checker (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        rec_valid_i,
    input logic        rec_ready_o,
    input logic [93:0] rec_t1_i,
    input logic [93:0] rec_t2_i,
    input logic [93:0] rec_t3_i,
    input logic [93:0] rec_t4_i,
    input logic [63:0] rec_cf_ms_i,
    input logic [63:0] rec_cf_sm_i,
    input logic        cal_valid_o,
    input logic        cal_reject_o,
    input logic        cal_setpoint_valid_o,
    input logic        cal_setpoint_upd_o,
    input logic        cal_ratio_busy_o,
    input logic        cal_ratio_done_o
);

  logic record_open_r;
  logic accept;

  assign accept = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      record_open_r <= 1'b0;
    end else if (accept) begin
      record_open_r <= 1'b1;
    end else if (cal_valid_o || cal_reject_o) begin
      record_open_r <= 1'b0;
    end
  end

  // the source keeps a record stable until it is taken
  record_held :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rec_valid_i && !rec_ready_o |=> rec_valid_i
      && $stable({rec_t1_i, rec_t2_i, rec_t3_i, rec_t4_i, rec_cf_ms_i, rec_cf_sm_i}));

  // exactly one answer per record; the next can be taken with the answer
  one_record_at_a_time :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      accept |-> !record_open_r || cal_valid_o || cal_reject_o);

  answer_only_for_record :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      cal_valid_o || cal_reject_o |-> record_open_r && !(cal_valid_o && cal_reject_o));

  answer_within_bound :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      accept |-> ##[1:60] (cal_valid_o || cal_reject_o));

  no_record_while_dividing :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      cal_ratio_busy_o |-> !rec_ready_o);

  done_ends_division :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      cal_ratio_done_o |-> $past(cal_ratio_busy_o) && !cal_ratio_busy_o);

  setpoint_valid_holds :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      $past(cal_setpoint_valid_o) |-> cal_setpoint_valid_o);

  update_with_result :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      cal_valid_o |-> cal_setpoint_upd_o && cal_setpoint_valid_o);

endmodule

module vp_cal_median_checker #(
    parameter int DEPTH = 15
) (
    input logic                  clk_ref_i,
    input logic                  rst_ref_n_i,
    input logic [           3:0] count_r,
    input logic [           3:0] size_r,
    input logic [DEPTH*64-1:0]   value_r,
    input logic [ DEPTH*4-1:0]   age_r
);

  logic sorted;
  logic ages_distinct;

  always_comb begin
    sorted = 1'b1;
    ages_distinct = 1'b1;
    for (int i = 0; i + 1 < DEPTH; i++) begin
      if (i + 1 < int'(count_r)
          && $signed(value_r[i*64+:64]) > $signed(value_r[(i+1)*64+:64])) begin
        sorted = 1'b0;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (j < int'(count_r) && age_r[i*4+:4] == age_r[j*4+:4]) begin
          ages_distinct = 1'b0;
        end
      end
    end
  end

  history_sorted :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) sorted);

  history_ages_distinct :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) ages_distinct);

  history_within_size :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      count_r <= size_r || count_r == 4'd0);

endmodule

bind vp_cal vp_cal_checker u_cal_checker (
    .clk_ref_i           (clk_ref_i),
    .rst_ref_n_i         (rst_ref_n_i),
    .rec_valid_i         (rec_valid_i),
    .rec_ready_o         (rec_ready_o),
    .rec_t1_i            (rec_t1_i),
    .rec_t2_i            (rec_t2_i),
    .rec_t3_i            (rec_t3_i),
    .rec_t4_i            (rec_t4_i),
    .rec_cf_ms_i         (rec_cf_ms_i),
    .rec_cf_sm_i         (rec_cf_sm_i),
    .cal_valid_o         (cal_valid_o),
    .cal_reject_o        (cal_reject_o),
    .cal_setpoint_valid_o(cal_setpoint_valid_o),
    .cal_setpoint_upd_o  (cal_setpoint_upd_o),
    .cal_ratio_busy_o    (cal_ratio_busy_o),
    .cal_ratio_done_o    (cal_ratio_done_o)
);

bind vp_cal_median vp_cal_median_checker u_median_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .count_r    (count_r),
    .size_r     (size_r),
    .value_r    (value_r),
    .age_r      (age_r)
);
