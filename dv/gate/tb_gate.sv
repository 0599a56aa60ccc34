`timescale 1ps / 1fs

module tb_gate;

  localparam real REF_HALF_PS = 8000.0;
  localparam real DMTD_HALF_PS = 8000.0 * 16385.0 / 16384.0;
  localparam real LINE_DELAY_PS = 3000.0;
  localparam integer POR_CYCLES = 12;
  localparam integer MAX_CYCLES = 6000;

  localparam [31:0] ID_VALUE = 32'h5650_0100;
  localparam [31:0] BUILD_VALUE = 32'h0000_0E03;
  localparam [63:0] MASTER_CLOCK_ID = 64'h0256_50FF_FE00_0001;
  localparam [63:0] SLAVE_CLOCK_ID = 64'h0256_50FF_FE00_0002;
  localparam [15:0] PORT_NUM = 16'd1;

  // register addresses
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_BUILD = 12'h004;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_CMD = 12'h018;
  localparam [11:0] REG_CLOCK_ID_LO = 12'h028;
  localparam [11:0] REG_MASTER_ID_LO = 12'h034;
  localparam [11:0] REG_MASTER_ID_HI = 12'h038;
  localparam [11:0] REG_MASTER_PORT = 12'h03C;
  localparam [11:0] REG_SYNC_INTERVAL = 12'h040;
  localparam [11:0] REG_ANNOUNCE_INTERVAL = 12'h044;
  localparam [11:0] REG_PPS_WIDTH = 12'h148;
  localparam [11:0] REG_SET_SEC_LO = 12'h160;
  localparam [11:0] REG_SET_NS = 12'h168;
  localparam [11:0] REG_COUNTER = 12'h200;

  localparam [31:0] CTRL_SLAVE = 32'h21;
  localparam [31:0] CTRL_MASTER = 32'h23;

  // counter indices
  localparam integer CNT_FCS = 0;
  localparam integer CNT_GIANT = 3;
  localparam integer CNT_VERSION = 6;
  localparam integer CNT_MALFORMED = 7;
  localparam integer CNT_RX_PTP = 15;
  localparam integer CNT_TX_FRAME = 16;

  // message types
  localparam [3:0] MSG_SYNC = 4'h0;
  localparam [3:0] MSG_DELAY_REQ = 4'h1;
  localparam [3:0] MSG_FOLLOW_UP = 4'h8;
  localparam [3:0] MSG_DELAY_RESP = 4'h9;
  localparam [3:0] MSG_ANNOUNCE = 4'hB;
  localparam [3:0] MSG_SIGNALING = 4'hC;

  localparam integer PPS_WIDTH = 4;
  localparam [31:0] SET_NS = 32'd999_999_200;
  localparam integer PPS_CYCLES = 50;

  integer errors = 0;
  integer trace_file;
  reg [8*256-1:0] trace_name;

  // clocks
  reg m_clk_ref = 1'b0;
  reg s_clk_ref = 1'b0;
  reg m_clk_dmtd = 1'b0;
  reg s_clk_dmtd = 1'b0;
  wire m_clk_rx;
  wire s_clk_rx;

  initial begin
    #(REF_HALF_PS);
    forever #(REF_HALF_PS) m_clk_ref = ~m_clk_ref;
  end

  initial begin
    #(5300.0);
    forever #(REF_HALF_PS) s_clk_ref = ~s_clk_ref;
  end

  initial begin
    #(1700.0);
    forever #(DMTD_HALF_PS) m_clk_dmtd = ~m_clk_dmtd;
  end

  initial begin
    #(6100.0);
    forever #(DMTD_HALF_PS) s_clk_dmtd = ~s_clk_dmtd;
  end

  assign #(LINE_DELAY_PS) s_clk_rx = m_clk_ref;
  assign #(LINE_DELAY_PS) m_clk_rx = s_clk_ref;

  reg rst_por_n = 1'b0;

  // master node
  wire [15:0] m_tx_data;
  wire [ 1:0] m_tx_en;
  wire [ 1:0] m_tx_er;
  reg  [15:0] m_rx_data = 16'h0000;
  reg  [ 1:0] m_rx_dv = 2'b00;
  reg  [ 1:0] m_rx_er = 2'b00;
  reg         m_rx_sync = 1'b0;
  wire        m_dac_loc_sclk;
  wire        m_dac_loc_cs_n;
  wire        m_dac_loc_mosi;
  wire        m_dac_hlp_sclk;
  wire        m_dac_hlp_cs_n;
  wire        m_dac_hlp_mosi;
  wire        m_pps;
  wire        m_irq;
  reg         m_psel = 1'b0;
  reg         m_penable = 1'b0;
  reg         m_pwrite = 1'b0;
  reg  [11:0] m_paddr = 12'h000;
  reg  [31:0] m_pwdata = 32'h0;
  wire [31:0] m_prdata;
  wire        m_pready;
  wire        m_pslverr;

  vp_top u_master (
      .clk_ref_i        (m_clk_ref),
      .clk_rx_i         (m_clk_rx),
      .clk_dmtd_i       (m_clk_dmtd),
      .rst_por_n_i      (rst_por_n),
      .rst_ref_n_i      (1'b1),
      .rst_rx_n_i       (1'b1),
      .rst_dmtd_n_i     (1'b1),
      .pcs_rx_data_i    (m_rx_data),
      .pcs_rx_dv_i      (m_rx_dv),
      .pcs_rx_er_i      (m_rx_er),
      .pcs_rx_sync_i    (m_rx_sync),
      .pcs_rx_bitslide_i(5'd3),
      .pcs_tx_data_o    (m_tx_data),
      .pcs_tx_en_o      (m_tx_en),
      .pcs_tx_er_o      (m_tx_er),
      .dac_loc_sclk_o   (m_dac_loc_sclk),
      .dac_loc_cs_n_o   (m_dac_loc_cs_n),
      .dac_loc_mosi_o   (m_dac_loc_mosi),
      .dac_hlp_sclk_o   (m_dac_hlp_sclk),
      .dac_hlp_cs_n_o   (m_dac_hlp_cs_n),
      .dac_hlp_mosi_o   (m_dac_hlp_mosi),
      .ext_10m_i        (1'b0),
      .ext_pps_i        (1'b0),
      .pps_o            (m_pps),
      .apb_psel_i       (m_psel),
      .apb_penable_i    (m_penable),
      .apb_pwrite_i     (m_pwrite),
      .apb_paddr_i      (m_paddr),
      .apb_pwdata_i     (m_pwdata),
      .apb_pstrb_i      (4'hF),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (m_prdata),
      .apb_pready_o     (m_pready),
      .apb_pslverr_o    (m_pslverr),
      .irq_o            (m_irq)
  );

  // slave node
  wire [15:0] s_tx_data;
  wire [ 1:0] s_tx_en;
  wire [ 1:0] s_tx_er;
  reg  [15:0] s_rx_data = 16'h0000;
  reg  [ 1:0] s_rx_dv = 2'b00;
  reg  [ 1:0] s_rx_er = 2'b00;
  reg         s_rx_sync = 1'b0;
  wire        s_dac_loc_sclk;
  wire        s_dac_loc_cs_n;
  wire        s_dac_loc_mosi;
  wire        s_dac_hlp_sclk;
  wire        s_dac_hlp_cs_n;
  wire        s_dac_hlp_mosi;
  wire        s_pps;
  wire        s_irq;
  reg         s_psel = 1'b0;
  reg         s_penable = 1'b0;
  reg         s_pwrite = 1'b0;
  reg  [11:0] s_paddr = 12'h000;
  reg  [31:0] s_pwdata = 32'h0;
  wire [31:0] s_prdata;
  wire        s_pready;
  wire        s_pslverr;

  vp_top u_slave (
      .clk_ref_i        (s_clk_ref),
      .clk_rx_i         (s_clk_rx),
      .clk_dmtd_i       (s_clk_dmtd),
      .rst_por_n_i      (rst_por_n),
      .rst_ref_n_i      (1'b1),
      .rst_rx_n_i       (1'b1),
      .rst_dmtd_n_i     (1'b1),
      .pcs_rx_data_i    (s_rx_data),
      .pcs_rx_dv_i      (s_rx_dv),
      .pcs_rx_er_i      (s_rx_er),
      .pcs_rx_sync_i    (s_rx_sync),
      .pcs_rx_bitslide_i(5'd7),
      .pcs_tx_data_o    (s_tx_data),
      .pcs_tx_en_o      (s_tx_en),
      .pcs_tx_er_o      (s_tx_er),
      .dac_loc_sclk_o   (s_dac_loc_sclk),
      .dac_loc_cs_n_o   (s_dac_loc_cs_n),
      .dac_loc_mosi_o   (s_dac_loc_mosi),
      .dac_hlp_sclk_o   (s_dac_hlp_sclk),
      .dac_hlp_cs_n_o   (s_dac_hlp_cs_n),
      .dac_hlp_mosi_o   (s_dac_hlp_mosi),
      .ext_10m_i        (1'b0),
      .ext_pps_i        (1'b0),
      .pps_o            (s_pps),
      .apb_psel_i       (s_psel),
      .apb_penable_i    (s_penable),
      .apb_pwrite_i     (s_pwrite),
      .apb_paddr_i      (s_paddr),
      .apb_pwdata_i     (s_pwdata),
      .apb_pstrb_i      (4'hF),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (s_prdata),
      .apb_pready_o     (s_pready),
      .apb_pslverr_o    (s_pslverr),
      .irq_o            (s_irq)
  );

  // line between the nodes
  // each side samples the far transmitter in the middle of its cycle and
  // presents it to the near receiver, whose clock is the far ref clock
  // delayed by the line
  always @(negedge m_clk_ref) begin
    s_rx_data <= m_tx_data;
    s_rx_dv   <= m_tx_en;
    s_rx_er   <= m_tx_er;
  end

  always @(negedge s_clk_ref) begin
    m_rx_data <= s_tx_data;
    m_rx_dv   <= s_tx_en;
    m_rx_er   <= s_tx_er;
  end

  // cycle count and watchdog
  integer cycle = 0;
  reg     released = 1'b0;

  always @(posedge m_clk_ref) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // control outputs known from the release of reset on
  function automatic known(input [63:0] value);
    known = ^value !== 1'bx;
  endfunction

  always @(negedge m_clk_ref) begin
    if (released && !known({m_tx_en, m_tx_er, m_dac_loc_sclk, m_dac_loc_cs_n, m_dac_loc_mosi,
                            m_dac_hlp_sclk, m_dac_hlp_cs_n, m_dac_hlp_mosi, m_pps, m_irq,
                            m_pready, m_pslverr})) begin
      $display("ERROR master control output unknown in cycle %0d", cycle);
      errors = errors + 1;
    end
  end

  always @(negedge s_clk_ref) begin
    if (released && !known({s_tx_en, s_tx_er, s_dac_loc_sclk, s_dac_loc_cs_n, s_dac_loc_mosi,
                            s_dac_hlp_sclk, s_dac_hlp_cs_n, s_dac_hlp_mosi, s_pps, s_irq,
                            s_pready, s_pslverr})) begin
      $display("ERROR slave control output unknown in cycle %0d", cycle);
      errors = errors + 1;
    end
  end

  // output trace for the comparison of netlist and RTL
  always @(negedge m_clk_ref) begin
    if (released) begin
      $fdisplay(trace_file, "%0d %h %b %b %b%b%b %b%b%b %b %b %h %b %b | %h %b %b %b%b%b %b%b%b %b %b %h %b %b",
                cycle, m_tx_data, m_tx_en, m_tx_er, m_dac_loc_sclk, m_dac_loc_cs_n,
                m_dac_loc_mosi, m_dac_hlp_sclk, m_dac_hlp_cs_n, m_dac_hlp_mosi, m_pps, m_irq,
                m_prdata, m_pready, m_pslverr, s_tx_data, s_tx_en, s_tx_er, s_dac_loc_sclk,
                s_dac_loc_cs_n, s_dac_loc_mosi, s_dac_hlp_sclk, s_dac_hlp_cs_n, s_dac_hlp_mosi,
                s_pps, s_irq, s_prdata, s_pready, s_pslverr);
    end
  end

  // transmitted frames
  reg [7:0] m_octets[0:2047];
  reg [7:0] s_octets[0:2047];
  integer m_count = 0;
  integer s_count = 0;

  // what each node has sent, by message type
  integer m_sent[0:15];
  integer s_sent[0:15];
  reg [15:0] m_sync_seq;
  reg [15:0] m_fup_seq;
  reg [15:0] s_dreq_seq;
  reg [15:0] m_dresp_seq;
  reg [79:0] m_dresp_requester;
  reg        m_fup_matches = 1'b0;
  reg        m_dresp_matches = 1'b0;
  integer    type_index;

  initial begin
    for (type_index = 0; type_index < 16; type_index = type_index + 1) begin
      m_sent[type_index] = 0;
      s_sent[type_index] = 0;
    end
  end

  function automatic [31:0] crc_step(input [31:0] crc, input [7:0] octet);
    integer bit_index;
    reg [31:0] value;
    begin
      value = crc ^ {24'h0, octet};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      end
      crc_step = value;
    end
  endfunction

  function automatic [15:0] expected_length(input [3:0] message_type);
    case (message_type)
      MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: expected_length = 16'd44;
      MSG_DELAY_RESP: expected_length = 16'd54;
      MSG_ANNOUNCE: expected_length = 16'd64;
      MSG_SIGNALING: expected_length = 16'd70;
      default: expected_length = 16'hFFFF;
    endcase
  endfunction

  function automatic [7:0] expected_control(input [3:0] message_type);
    case (message_type)
      MSG_SYNC: expected_control = 8'd0;
      MSG_DELAY_REQ: expected_control = 8'd1;
      MSG_FOLLOW_UP: expected_control = 8'd2;
      MSG_DELAY_RESP: expected_control = 8'd3;
      default: expected_control = 8'd5;
    endcase
  endfunction

  // checks one frame from preamble to FCS against the frame and header rules
  task automatic check_frame(input is_master, input integer count);
    integer start;
    integer index;
    reg [31:0] crc;
    reg [7:0] frame[0:2047];
    integer length;
    reg [3:0] message_type;
    reg [79:0] source;
    reg [15:0] sequence_id;
    reg [79:0] requester;
    reg [63:0] clock_id;
    begin
      start = 0;
      for (index = 0; index < count; index = index + 1) begin
        frame[index] = is_master ? m_octets[index] : s_octets[index];
      end
      while (start < count && frame[start] == 8'h55) start = start + 1;
      if (start == 0 || start >= count || frame[start] !== 8'hD5) begin
        $display("ERROR %s frame without preamble and SFD", is_master ? "master" : "slave");
        errors = errors + 1;
      end else begin
        start  = start + 1;
        length = count - start;
        crc    = 32'hFFFF_FFFF;
        for (index = start; index < count; index = index + 1) begin
          crc = crc_step(crc, frame[index]);
        end
        message_type = frame[start+14][3:0];
        source = 80'h0;
        for (index = 0; index < 10; index = index + 1) begin
          source = {source[71:0], frame[start+14+20+index]};
        end
        sequence_id = {frame[start+14+30], frame[start+14+31]};
        clock_id = is_master ? MASTER_CLOCK_ID : SLAVE_CLOCK_ID;
        if (crc !== 32'hDEBB_20E3) begin
          $display("ERROR %s frame FCS residue %h", is_master ? "master" : "slave", crc);
          errors = errors + 1;
        end
        if ({frame[start], frame[start+1], frame[start+2], frame[start+3], frame[start+4],
             frame[start+5]} !== 48'h01_1B_19_00_00_00 ||
            {frame[start+12], frame[start+13]} !== 16'h88F7 ||
            frame[start+14+1] !== 8'h12 ||
            {frame[start+14+2], frame[start+14+3]} !== expected_length(message_type) ||
            frame[start+14+32] !== expected_control(message_type) ||
            source !== {clock_id, PORT_NUM} ||
            length < 14 + expected_length(message_type) + 4) begin
          $display("ERROR %s frame of type %h, %0d octets: header fields wrong",
                   is_master ? "master" : "slave", message_type, length);
          errors = errors + 1;
        end
        if (is_master) begin
          m_sent[message_type] = m_sent[message_type] + 1;
          if (message_type == MSG_SYNC) m_sync_seq = sequence_id;
          if (message_type == MSG_FOLLOW_UP) begin
            m_fup_seq = sequence_id;
            m_fup_matches = m_fup_seq == m_sync_seq;
          end
          if (message_type == MSG_DELAY_RESP) begin
            requester = 80'h0;
            for (index = 0; index < 10; index = index + 1) begin
              requester = {requester[71:0], frame[start+14+44+index]};
            end
            m_dresp_seq = sequence_id;
            m_dresp_requester = requester;
            m_dresp_matches = requester == {SLAVE_CLOCK_ID, PORT_NUM} && sequence_id == s_dreq_seq;
          end
        end else begin
          s_sent[message_type] = s_sent[message_type] + 1;
          if (message_type == MSG_DELAY_REQ) s_dreq_seq = sequence_id;
        end
      end
    end
  endtask

  always @(negedge m_clk_ref) begin
    if (released) begin
      if (m_tx_en[0]) begin
        m_octets[m_count] = m_tx_data[7:0];
        m_count = m_count + 1;
      end
      if (m_tx_en[1]) begin
        m_octets[m_count] = m_tx_data[15:8];
        m_count = m_count + 1;
      end
      if (m_tx_en == 2'b00 && m_count > 0) begin
        check_frame(1'b1, m_count);
        m_count = 0;
      end
    end
  end

  always @(negedge s_clk_ref) begin
    if (released) begin
      if (s_tx_en[0]) begin
        s_octets[s_count] = s_tx_data[7:0];
        s_count = s_count + 1;
      end
      if (s_tx_en[1]) begin
        s_octets[s_count] = s_tx_data[15:8];
        s_count = s_count + 1;
      end
      if (s_tx_en == 2'b00 && s_count > 0) begin
        check_frame(1'b0, s_count);
        s_count = 0;
      end
    end
  end

  // register port of each node
  task automatic apb_access(input is_master, input write, input [11:0] address,
                            input [31:0] wdata, output [31:0] rdata);
    begin
      if (is_master) begin
        @(posedge m_clk_ref) #1000;
        m_psel = 1'b1;
        m_pwrite = write;
        m_paddr = address;
        m_pwdata = wdata;
        @(posedge m_clk_ref) #1000;
        m_penable = 1'b1;
        @(posedge m_clk_ref);
        while (m_pready !== 1'b1) @(posedge m_clk_ref);
        rdata = m_prdata;
        #1000;
        m_psel = 1'b0;
        m_penable = 1'b0;
      end else begin
        @(posedge s_clk_ref) #1000;
        s_psel = 1'b1;
        s_pwrite = write;
        s_paddr = address;
        s_pwdata = wdata;
        @(posedge s_clk_ref) #1000;
        s_penable = 1'b1;
        @(posedge s_clk_ref);
        while (s_pready !== 1'b1) @(posedge s_clk_ref);
        rdata = s_prdata;
        #1000;
        s_psel = 1'b0;
        s_penable = 1'b0;
      end
    end
  endtask

  reg [31:0] unused_data;

  task automatic write_reg(input is_master, input [11:0] address, input [31:0] data);
    apb_access(is_master, 1'b1, address, data, unused_data);
  endtask

  task automatic expect_reg(input is_master, input [11:0] address, input [31:0] expected,
                            input [31:0] mask);
    reg [31:0] data;
    begin
      apb_access(is_master, 1'b0, address, 32'h0, data);
      if ((data & mask) !== (expected & mask)) begin
        $display("ERROR %s register %h reads %h, expected %h under mask %h",
                 is_master ? "master" : "slave", address, data, expected, mask);
        errors = errors + 1;
      end
    end
  endtask

  task automatic expect_counter_at_least(input is_master, input integer index,
                                         input integer least);
    reg [31:0] data;
    begin
      apb_access(is_master, 1'b0, REG_COUNTER + 4 * index, 32'h0, data);
      if (data === 32'hx || data < least) begin
        $display("ERROR %s counter %0d is %0d, expected at least %0d",
                 is_master ? "master" : "slave", index, data, least);
        errors = errors + 1;
      end
    end
  endtask

  // pps output of the master
  integer pps_rise_cycle = -1;
  integer pps_high_cycles = 0;
  reg     pps_previous = 1'b0;

  always @(negedge m_clk_ref) begin
    if (released) begin
      if (m_pps === 1'b1 && pps_previous !== 1'b1 && pps_rise_cycle < 0) begin
        pps_rise_cycle = cycle;
      end
      if (m_pps === 1'b1) pps_high_cycles = pps_high_cycles + 1;
      pps_previous = m_pps;
    end
  end

  integer set_cycle;
  integer index;

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "trace.txt";
    trace_file = $fopen(trace_name, "w");

    // power-on reset from an unknown state
    repeat (POR_CYCLES) @(posedge m_clk_ref);
    #2000 rst_por_n = 1'b1;
    released = 1'b1;

    // The slave's calm flag is forced high, because its first Delay_Req would
    // otherwise wait 6(N+1) = 98,310 ref cycles, far longer than a gate-level
    // run can take. The calm output and the Delay_Req hold have their own
    // tests in the vp_dmtd and vp_ptp benches.
    force u_slave.rx_stamp_calm = 1'b1;
    m_rx_sync = 1'b1;
    s_rx_sync = 1'b1;
    repeat (8) @(posedge m_clk_ref);

    // identity and build
    expect_reg(1'b1, REG_ID, ID_VALUE, 32'hFFFF_FFFF);
    expect_reg(1'b1, REG_BUILD, BUILD_VALUE, 32'hFFFF_FFFF);
    expect_reg(1'b0, REG_ID, ID_VALUE, 32'hFFFF_FFFF);
    expect_reg(1'b0, REG_BUILD, BUILD_VALUE, 32'hFFFF_FFFF);
    expect_reg(1'b1, REG_CTRL, CTRL_SLAVE, 32'h0000_003F);

    // roles and identities, taken at the next enable
    write_reg(1'b1, REG_CTRL, 32'h0);
    write_reg(1'b0, REG_CTRL, 32'h0);
    write_reg(1'b0, REG_CLOCK_ID_LO, SLAVE_CLOCK_ID[31:0]);
    expect_reg(1'b0, REG_CLOCK_ID_LO, SLAVE_CLOCK_ID[31:0], 32'hFFFF_FFFF);
    write_reg(1'b1, REG_ANNOUNCE_INTERVAL, 32'd400);
    write_reg(1'b1, REG_SYNC_INTERVAL, 32'd700);
    write_reg(1'b0, REG_CTRL, CTRL_SLAVE);
    write_reg(1'b1, REG_CTRL, CTRL_MASTER);

    // one Announce, Sync, Follow_Up, Delay_Req and Delay_Resp
    while (!(m_sent[MSG_DELAY_RESP] > 0 && m_sent[MSG_ANNOUNCE] > 0)) @(posedge m_clk_ref);
    repeat (100) @(posedge m_clk_ref);

    if (m_sent[MSG_SYNC] == 0 || m_sent[MSG_FOLLOW_UP] == 0 || !m_fup_matches) begin
      $display("ERROR master sent %0d Sync and %0d Follow_Up, sequence match %b",
               m_sent[MSG_SYNC], m_sent[MSG_FOLLOW_UP], m_fup_matches);
      errors = errors + 1;
    end
    if (s_sent[MSG_DELAY_REQ] == 0 || !m_dresp_matches) begin
      $display("ERROR slave sent %0d Delay_Req, Delay_Resp to %h sequence %h",
               s_sent[MSG_DELAY_REQ], m_dresp_requester, m_dresp_seq);
      errors = errors + 1;
    end
    for (index = 0; index < 16; index = index + 1) begin
      if (index != MSG_DELAY_REQ && s_sent[index] != 0) begin
        $display("ERROR slave sent %0d messages of type %h", s_sent[index], index);
        errors = errors + 1;
      end
    end
    if (m_sent[MSG_DELAY_REQ] != 0) begin
      $display("ERROR master sent a Delay_Req");
      errors = errors + 1;
    end

    // the slave follows the master
    expect_reg(1'b0, REG_STATUS, 32'h0000_0009, 32'h0000_0009);
    expect_reg(1'b0, REG_MASTER_ID_LO, MASTER_CLOCK_ID[31:0], 32'hFFFF_FFFF);
    expect_reg(1'b0, REG_MASTER_ID_HI, MASTER_CLOCK_ID[63:32], 32'hFFFF_FFFF);
    expect_reg(1'b0, REG_MASTER_PORT, {16'h0, PORT_NUM}, 32'hFFFF_FFFF);
    expect_reg(1'b1, REG_STATUS, 32'h0000_0001, 32'h0000_0001);

    // no frame dropped for its framing or header, every message seen
    for (index = CNT_FCS; index <= CNT_GIANT; index = index + 1) begin
      expect_reg(1'b0, REG_COUNTER + 4 * index, 32'h0, 32'hFFFF_FFFF);
      expect_reg(1'b1, REG_COUNTER + 4 * index, 32'h0, 32'hFFFF_FFFF);
    end
    expect_reg(1'b0, REG_COUNTER + 4 * CNT_VERSION, 32'h0, 32'hFFFF_FFFF);
    expect_reg(1'b0, REG_COUNTER + 4 * CNT_MALFORMED, 32'h0, 32'hFFFF_FFFF);
    expect_reg(1'b1, REG_COUNTER + 4 * CNT_MALFORMED, 32'h0, 32'hFFFF_FFFF);
    expect_counter_at_least(1'b0, CNT_RX_PTP, 4);
    expect_counter_at_least(1'b0, CNT_TX_FRAME, s_sent[MSG_DELAY_REQ]);
    expect_counter_at_least(1'b1, CNT_RX_PTP, 1);
    expect_counter_at_least(1'b1, CNT_TX_FRAME, 4);

    // a set just before a whole second gives one pps pulse at the second
    if (pps_rise_cycle >= 0) begin
      $display("ERROR pps before any whole second, in cycle %0d", pps_rise_cycle);
      errors = errors + 1;
      pps_rise_cycle = -1;
    end
    pps_high_cycles = 0;
    write_reg(1'b1, REG_PPS_WIDTH, PPS_WIDTH);
    write_reg(1'b1, REG_SET_SEC_LO, 32'd5);
    write_reg(1'b1, REG_SET_NS, SET_NS);
    write_reg(1'b1, REG_CMD, 32'h1);
    set_cycle = cycle;
    repeat (PPS_CYCLES + 20) @(posedge m_clk_ref);
    if (pps_rise_cycle < set_cycle + PPS_CYCLES || pps_rise_cycle > set_cycle + PPS_CYCLES + 6 ||
        pps_high_cycles != PPS_WIDTH) begin
      $display("ERROR pps rose %0d cycles after the set, high for %0d cycles",
               pps_rise_cycle - set_cycle, pps_high_cycles);
      errors = errors + 1;
    end

    $display("master sent %0d Announce, %0d Sync, %0d Follow_Up, %0d Delay_Resp, %0d Signaling",
             m_sent[MSG_ANNOUNCE], m_sent[MSG_SYNC], m_sent[MSG_FOLLOW_UP],
             m_sent[MSG_DELAY_RESP], m_sent[MSG_SIGNALING]);
    $display("slave sent %0d Delay_Req, pps rose %0d cycles after the set", s_sent[MSG_DELAY_REQ],
             pps_rise_cycle - set_cycle);

    $fclose(trace_file);
    if (errors == 0) begin
      $display("PASS gate: exchange, registers, pps and known outputs in %0d cycles", cycle);
    end else begin
      $display("FAIL gate: %0d errors", errors);
    end
    $finish;
  end

endmodule
