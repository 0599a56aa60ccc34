`timescale 1ps / 1fs

module tb_node #(
    parameter integer        MASTER_EN   = 1,
    parameter integer        EXTREF_EN   = 1,
    parameter bit            ROLE_MASTER = 1'b0,
    parameter integer        LOG2        = 10,
    parameter logic   [47:0] MAC_ADDR    = 48'h02_56_50_00_00_01,
    parameter logic   [63:0] CLOCK_ID    = 64'h0256_50FF_FE00_0001,
    parameter logic   [31:0] DTX         = 32'd0,
    parameter logic   [31:0] DRX         = 32'd0,
    parameter logic   [31:0] ALPHA       = 32'd0,
    parameter logic   [31:0] PPS_PERIOD  = 32'd16000,
    parameter real           JITTER_PS   = 2.0,
    parameter integer        SEED        = 1,
    parameter string         NAME        = "node"
) (
    input  wire        rst_por_n_i,
    input  wire        clk_rx_i,
    input  wire [15:0] pcs_rx_data_i,
    input  wire [ 1:0] pcs_rx_dv_i,
    input  wire [ 1:0] pcs_rx_er_i,
    input  wire        pcs_rx_sync_i,
    input  wire [ 4:0] pcs_rx_bitslide_i,
    input  wire        ext_10m_i,
    input  wire        ext_pps_i,
    output wire        clk_ref_o,
    output wire [15:0] pcs_tx_data_o,
    output wire [ 1:0] pcs_tx_en_o,
    output wire [ 1:0] pcs_tx_er_o,
    output wire        pps_o
);

  `include "vp_regs.vh"
  `include "vp_pcap_dpi.svh"

  localparam integer N = 1 << LOG2;

  // gains and thresholds of the servo section for N = 2^10, or the reset values of
  // vp_top with TB_DEFAULT_GAINS
  localparam logic [31:0] PHASE_KP = 32'h0009_9C40;
  localparam logic [31:0] PHASE_KI = 32'h000E_9C40;
  localparam logic [31:0] FREQ_KP = 32'h0000_0000;
  localparam logic [31:0] FREQ_KI = 32'h0007_9C40;
  localparam logic [31:0] LOCK = 32'h0040_0010;
  localparam logic [31:0] FREQ_TOL = 32'd1;

  // exchanges every 100 us, announce and calibration every millisecond
  localparam logic [31:0] SYNC_INTERVAL = 32'd6250;
  localparam logic [31:0] ANNOUNCE_INTERVAL = 32'd62500;
  localparam logic [31:0] SIGNAL_INTERVAL = 32'd62500;
  localparam logic [31:0] FUP_TIMEOUT = 32'd3125;
  localparam logic [31:0] DRESP_TIMEOUT = 32'd4375;
  localparam logic [31:0] ANNOUNCE_TIMEOUT = 32'd187500;

  logic        rst_ref_n = 1'b1;
  logic        rst_rx_n = 1'b1;
  logic        rst_dmtd_n = 1'b1;

  wire         clk_dmtd;
  wire  [15:0] loc_code;
  wire  [15:0] hlp_code;
  wire         dac_loc_sclk;
  wire         dac_loc_cs_n;
  wire         dac_loc_mosi;
  wire         dac_hlp_sclk;
  wire         dac_hlp_cs_n;
  wire         dac_hlp_mosi;

  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [ 3:0] apb_pstrb = '0;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;
  wire         irq;

  // oscillators and their dacs
  vp_vcxo #(
      .JITTER_PS(JITTER_PS),
      .START_PS (2000.0),
      .SEED     (SEED)
  ) u_loc_vcxo (
      .code_i(loc_code),
      .clk_o (clk_ref_o)
  );

  vp_vcxo #(
      .RATIO_NUM(N),
      .RATIO_DEN(N + 1),
      .JITTER_PS(JITTER_PS),
      .START_PS (5000.0),
      .SEED     (SEED + 1)
  ) u_hlp_vcxo (
      .code_i(hlp_code),
      .clk_o (clk_dmtd)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME({NAME, " local dac"})
  ) u_loc_dac (
      .sclk_i(dac_loc_sclk),
      .cs_n_i(dac_loc_cs_n),
      .mosi_i(dac_loc_mosi),
      .code_o(loc_code)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME({NAME, " helper dac"})
  ) u_hlp_dac (
      .sclk_i(dac_hlp_sclk),
      .cs_n_i(dac_hlp_cs_n),
      .mosi_i(dac_hlp_mosi),
      .code_o(hlp_code)
  );

  vp_top #(
      .VP_MASTER_EN            (MASTER_EN),
      .VP_EXTREF_EN            (EXTREF_EN),
      .VP_DMTD_LOG2            (LOG2),
      .VP_RST_ROLE_MASTER      (ROLE_MASTER),
      .VP_RST_MAC_ADDR         (MAC_ADDR),
      .VP_RST_CLOCK_ID         (CLOCK_ID),
      .VP_RST_SYNC_INTERVAL    (SYNC_INTERVAL),
      .VP_RST_ANNOUNCE_INTERVAL(ANNOUNCE_INTERVAL),
      .VP_RST_SIGNAL_INTERVAL  (SIGNAL_INTERVAL),
      .VP_RST_FUP_TIMEOUT      (FUP_TIMEOUT),
      .VP_RST_DRESP_TIMEOUT    (DRESP_TIMEOUT),
      .VP_RST_ANNOUNCE_TIMEOUT (ANNOUNCE_TIMEOUT),
      .VP_RST_DTX              (DTX),
      .VP_RST_DRX              (DRX),
      .VP_RST_ALPHA            (ALPHA),
`ifndef TB_DEFAULT_GAINS
      .VP_RST_HLP_KP           (PHASE_KP),
      .VP_RST_HLP_KI           (PHASE_KI),
      .VP_RST_FREQ_KP          (FREQ_KP),
      .VP_RST_FREQ_KI          (FREQ_KI),
      .VP_RST_PHASE_KP         (PHASE_KP),
      .VP_RST_PHASE_KI         (PHASE_KI),
      .VP_RST_LOCK             (LOCK),
      .VP_RST_FREQ_TOL         (FREQ_TOL),
`endif
      .VP_RST_HOLD_TAU         (32'd5),
      .VP_RST_PPS_PERIOD       (PPS_PERIOD),
      .VP_RST_PPS_WIDTH        (32'd100)
  ) u_top (
      .clk_ref_i        (clk_ref_o),
      .clk_rx_i         (clk_rx_i),
      .clk_dmtd_i       (clk_dmtd),
      .rst_por_n_i      (rst_por_n_i),
      .rst_ref_n_i      (rst_ref_n),
      .rst_rx_n_i       (rst_rx_n),
      .rst_dmtd_n_i     (rst_dmtd_n),
      .pcs_rx_data_i    (pcs_rx_data_i),
      .pcs_rx_dv_i      (pcs_rx_dv_i),
      .pcs_rx_er_i      (pcs_rx_er_i),
      .pcs_rx_sync_i    (pcs_rx_sync_i),
      .pcs_rx_bitslide_i(pcs_rx_bitslide_i),
      .pcs_tx_data_o    (pcs_tx_data_o),
      .pcs_tx_en_o      (pcs_tx_en_o),
      .pcs_tx_er_o      (pcs_tx_er_o),
      .dac_loc_sclk_o   (dac_loc_sclk),
      .dac_loc_cs_n_o   (dac_loc_cs_n),
      .dac_loc_mosi_o   (dac_loc_mosi),
      .dac_hlp_sclk_o   (dac_hlp_sclk),
      .dac_hlp_cs_n_o   (dac_hlp_cs_n),
      .dac_hlp_mosi_o   (dac_hlp_mosi),
      .ext_10m_i        (ext_10m_i),
      .ext_pps_i        (ext_pps_i),
      .pps_o            (pps_o),
      .apb_psel_i       (apb_psel),
      .apb_penable_i    (apb_penable),
      .apb_pwrite_i     (apb_pwrite),
      .apb_paddr_i      (apb_paddr),
      .apb_pwdata_i     (apb_pwdata),
      .apb_pstrb_i      (apb_pstrb),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (apb_prdata),
      .apb_pready_o     (apb_pready),
      .apb_pslverr_o    (apb_pslverr),
      .irq_o            (irq)
  );

  // apb4 master
  longint apb_writes = 0;
  longint apb_reads = 0;

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data);
    if (write) apb_writes++;
    else apb_reads++;
    @(posedge clk_ref_o);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= data;
    apb_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk_ref_o);
    apb_penable <= 1'b1;
    do @(posedge clk_ref_o); while (!apb_pready);
    read_data = apb_prdata;
    if (apb_pslverr) $error("%s: apb error at 0x%03h", NAME, addr);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic enable_pps_period();
    logic [31:0] ctrl;
    apb_read(VP_REG_CTRL, ctrl);
    apb_write(VP_REG_CTRL, ctrl | (32'd1 << VP_CTRL_PPS_PERIOD));
  endtask

  task automatic set_time(input logic [47:0] sec, input logic [29:0] ns);
    apb_write(VP_REG_SET_SEC_LO, sec[31:0]);
    apb_write(VP_REG_SET_SEC_HI, {16'd0, sec[47:32]});
    apb_write(VP_REG_SET_NS, {2'd0, ns});
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET);
  endtask

  task automatic step_time(input logic [47:0] sec, input logic [47:0] sub);
    apb_write(VP_REG_STEP_SEC_LO, sec[31:0]);
    apb_write(VP_REG_STEP_SEC_HI, {16'd0, sec[47:32]});
    apb_write(VP_REG_STEP_SUB_LO, sub[31:0]);
    apb_write(VP_REG_STEP_SUB_HI, {16'd0, sub[47:32]});
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_STEP);
  endtask

  // transmit capture, from a microsecond after power-on reset
  int     pcap = -1;
  bit     tap_on = 1'b0;
  longint frames_sent = 0;
  event   frame_sent;
  longint last_end_ps;
  int     last_length;
  byte    last_frame      [];

  string  pcap_path;

  initial begin
    string test;
    int    run_seed;
    if (!$value$plusargs("test=%s", test)) test = "run";
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
    pcap_path = $sformatf("%s_%0d_%s.pcap", test, run_seed, NAME);
    pcap = vp_pcap_open(pcap_path);
    if (pcap < 0) $fatal(1, "%s: cannot open %s", NAME, pcap_path);
  end

  always @(posedge rst_por_n_i) begin
    #(1.0e6);
    tap_on = 1'b1;
  end

  always @(negedge clk_ref_o) begin
    if (tap_on) begin
      int status;
      status = vp_pcap_word(pcap, longint'($realtime), int'(pcs_tx_data_o), int'(pcs_tx_en_o),
                            int'(pcs_tx_er_o));
      if (status == VP_PCAP_ERROR) $error("%s transmit: %s", NAME, vp_pcap_message(pcap));
      if (status == VP_PCAP_FRAME_OK) begin
        last_length = vp_pcap_last_length(pcap);
        last_frame  = new[last_length];
        foreach (last_frame[i]) last_frame[i] = byte'(vp_pcap_last_octet(pcap, i));
        last_end_ps = longint'($realtime);
        frames_sent++;
        ->frame_sent;
      end
    end
  end

  // ptp fields of the last frame sent, offsets from the start of the message
  function automatic int ptp_octet(input int offset);
    int index;
    index = 14 + offset;
    return (index < last_length) ? int'(last_frame[index]) & 8'hFF : -1;
  endfunction

  function automatic int ptp_type();
    return ptp_octet(0) & 4'hF;
  endfunction

  function automatic int ptp_seq();
    return (ptp_octet(30) << 8) | ptp_octet(31);
  endfunction

endmodule
