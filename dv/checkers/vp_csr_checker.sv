module vp_csr_checker (
    input wire        clk_ref_i,
    input wire        rst_ref_n_i,
    input wire        apb_psel_i,
    input wire        apb_penable_i,
    input wire        apb_pwrite_i,
    input wire [11:0] apb_paddr_i,
    input wire [31:0] apb_pwdata_i,
    input wire [ 3:0] apb_pstrb_i,
    input wire [31:0] apb_prdata_o,
    input wire        apb_pready_o,
    input wire        apb_pslverr_o,
    input wire        irq_o,
    input wire [15:0] irq_status_r,
    input wire [15:0] irq_enable_r,
    input wire [15:0] irq_set
);

  `include "vp_regs.vh"

  // every mapped word, written out from the register map
  function automatic bit mapped(input logic [11:0] address);
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    if (word >= VP_REG_COUNTER_BASE && word < VP_REG_COUNTER_BASE + 12'(4 * VP_CNT_NUM))
      return 1'b1;
    case (word)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018: return 1'b1;
      12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C: return 1'b1;
      12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C: return 1'b1;
      12'h060, 12'h064, 12'h068: return 1'b1;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C: return 1'b1;
      12'h0A0, 12'h0A4, 12'h0A8, 12'h0AC, 12'h0B0, 12'h0B4, 12'h0B8, 12'h0BC: return 1'b1;
      12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC, 12'h0D0, 12'h0D4, 12'h0D8, 12'h0DC: return 1'b1;
      12'h0E0, 12'h0E4, 12'h0E8, 12'h0EC, 12'h0F0, 12'h0F4, 12'h0F8: return 1'b1;
      12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C: return 1'b1;
      12'h120, 12'h124, 12'h128: return 1'b1;
      12'h140, 12'h144, 12'h148, 12'h150, 12'h154, 12'h158, 12'h15C: return 1'b1;
      12'h160, 12'h164, 12'h168, 12'h170, 12'h174, 12'h178, 12'h17C: return 1'b1;
      12'h180, 12'h184, 12'h188: return 1'b1;
      12'h1A0, 12'h1A4, 12'h1A8, 12'h1AC, 12'h1B0, 12'h1B4: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  wire setup = apb_psel_i && !apb_penable_i;
  wire access = apb_psel_i && apb_penable_i;

  // no transfer completes in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk_ref_i) !rst_ref_n_i |-> !apb_pready_o);

  // bus protocol of the requester
  a_setup_then_access :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) setup |=> access);

  a_request_held :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
    (setup || (access && !apb_pready_o)) |=> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ));

  // zero wait states once out of reset
  a_no_wait_state :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) $past(
      rst_ref_n_i
  ) && access |-> apb_pready_o);

  // error exactly on an unmapped address, and only in an access cycle
  a_slverr_unmapped :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
    access && apb_pready_o |-> apb_pslverr_o == !mapped(
      apb_paddr_i
  ));

  a_slverr_in_access :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) apb_pslverr_o |-> access);

  // read data moves only at the end of a read's setup or waiting cycle
  a_prdata_stable :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) !$past(
      apb_psel_i && !apb_pwrite_i && (!apb_penable_i || !apb_pready_o)
  ) |-> $stable(
      apb_prdata_o
  ));

  // a source pulse always leaves its bit set, whatever the write
  a_irq_set :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) irq_set != 16'd0 |=> ($past(
      irq_set
  ) & ~irq_status_r) == 16'd0);

  a_irq_level :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) $past(
      rst_ref_n_i
  ) |-> irq_o == $past(
      |(irq_status_r & irq_enable_r)
  ));

endmodule

module vp_csr_count_checker #(
    parameter integer COUNT_NUM = 32,
    parameter integer COUNT_W   = 32
) (
    input wire                         clk_ref_i,
    input wire                         rst_ref_n_i,
    input wire [        COUNT_NUM-1:0] cnt_evt_i,
    input wire [        COUNT_NUM-1:0] clear,
    input wire [COUNT_NUM*COUNT_W-1:0] count_r,
    input wire                         sat_evt_o
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNT_NUM-1:0] reaches_max;

  // $past of a net declared inside the generate block gives wrong values
  // under Verilator 5.052, so the properties index count_r directly.
  for (genvar i = 0; i < COUNT_NUM; i++) begin : g_count
    // never wraps, never loses an event below the maximum
    a_saturates :
    assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      count_r[i*COUNT_W+:COUNT_W] == COUNT_MAX && !clear[i]
        |=> count_r[i*COUNT_W+:COUNT_W] == COUNT_MAX);

    a_counts :
    assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      count_r[i*COUNT_W+:COUNT_W] != COUNT_MAX && !clear[i]
        |=> count_r[i*COUNT_W+:COUNT_W] == $past(
        count_r[i*COUNT_W+:COUNT_W]
    ) + COUNT_W'($past(
        cnt_evt_i[i]
    )));

    // an event meeting a clear is counted after it
    a_clear_keeps_event :
    assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      clear[i] |=> count_r[i*COUNT_W+:COUNT_W] == COUNT_W'($past(
        cnt_evt_i[i]
    )));

    assign reaches_max[i] = !clear[i] && cnt_evt_i[i]
        && count_r[i*COUNT_W+:COUNT_W] == COUNT_MAX - 1'b1;
  end

  a_saturation_event :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) ##1 sat_evt_o == $past(
      |reaches_max
  ));

endmodule

bind vp_csr vp_csr_checker u_vp_csr_checker (
    .clk_ref_i    (clk_ref_i),
    .rst_ref_n_i  (rst_ref_n_i),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_prdata_o (apb_prdata_o),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .irq_o        (irq_o),
    .irq_status_r (irq_status_r),
    .irq_enable_r (irq_enable_r),
    .irq_set      (irq_set)
);

bind vp_csr_count vp_csr_count_checker #(
    .COUNT_NUM(VP_CNT_NUM),
    .COUNT_W  (VP_CNT_W)
) u_vp_csr_count_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .cnt_evt_i  (cnt_evt_i),
    .clear      (clear),
    .count_r    (count_r),
    .sat_evt_o  (sat_evt_o)
);
