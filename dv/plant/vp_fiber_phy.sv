`timescale 1ps / 1fs

module vp_fiber_phy #(
    parameter real    TX_LATENCY_PS   = 100000.0,
    parameter real    RX_LATENCY_PS   = 150000.0,
    parameter real    FIBER_PS        = 10.0e6,
    parameter real    ALPHA           = 0.0,
    parameter bit     MASTER_TO_SLAVE = 1'b0,
    parameter real    LOCK_WAIT_PS    = 2.0e6,
    parameter real    CORRUPT_RATE    = 0.0,
    parameter integer SEED            = 1
) (
    // far end, its reference clock and gmii-16 transmit words
    input wire        far_clk_i,
    input wire [15:0] far_tx_data_i,
    input wire [ 1:0] far_tx_en_i,
    input wire [ 1:0] far_tx_er_i,

    // near end, recovered clock and receive words
    output logic        rx_clk_o,
    output logic [15:0] rx_data_o,
    output logic [ 1:0] rx_dv_o,
    output logic [ 1:0] rx_er_o,
    output logic        rx_sync_o,
    output logic [ 4:0] rx_bitslide_o
);

  import vp_plant_pkg::*;

  localparam real UI_PS = 800.0;

  typedef struct {
    longint      time_fs;
    logic        level;
    logic [15:0] data;
    logic [1:0]  en;
    logic [1:0]  er;
  } edge_t;

  // knobs a test may change at run time
  real           fiber_ps = FIBER_PS;
  real           alpha = ALPHA;
  real           corrupt_rate = CORRUPT_RATE;
  integer        force_slide = -1;
  real           lock_wait_ps = LOCK_WAIT_PS;

  // state visible to the testbench
  longint        rx_fs;
  integer        slide;
  bit            link_down;
  longint        frames_in;
  longint        frames_corrupted;
  longint        frames_out;
  logic   [ 3:0] last_msg_type;
  logic   [15:0] last_seq;
  event          frame_out;

  edge_t         pending                     [$];
  event          pushed;
  integer        seed;

  // transmit side frame tracking
  bit            in_frame_tx;
  integer        word_tx;
  bit            corrupt_frame;
  integer        corrupt_word;
  integer        corrupt_bit;

  // receive side gating
  bit            wait_boundary;
  bit            in_frame_rx;
  bit            cut_frame;
  logic   [ 7:0] frame_octets                [$];

  function automatic real fiber_delay_ps();
    return MASTER_TO_SLAVE ? fiber_ps * (1.0 + alpha) : fiber_ps;
  endfunction

  // the fiber and far transmit part is taken at the far end, the receive part at
  // the near end, so a new bit slide moves the recovered clock at once
  function automatic longint flight_fs();
    return longint'((TX_LATENCY_PS + fiber_delay_ps()) * 1000.0 + 0.5);
  endfunction

  function automatic longint receive_fs(input integer bits);
    return longint'((RX_LATENCY_PS + UI_PS * $itor(bits)) * 1000.0 + 0.5);
  endfunction

  task automatic draw_slide();
    if (force_slide >= 0) begin
      slide = force_slide;
      force_slide = -1;
    end else begin
      slide = $unsigned($random(seed)) % 20;
    end
    rx_bitslide_o = slide[4:0];
    rx_fs = receive_fs(slide);
  endtask

  // total delay from a far reference edge to the recovered edge it becomes
  function automatic longint delay_fs();
    return flight_fs() + rx_fs;
  endfunction

  function automatic real delay_ps();
    return $itor(delay_fs()) / 1000.0;
  endfunction

  // new bit slide on relock, sync once the aligner has settled
  task automatic relock();
    draw_slide();
    wait_fs(longint'(lock_wait_ps * 1000.0));
    wait_boundary = 1'b1;
    link_down = 1'b0;
    rx_sync_o = 1'b1;
  endtask

  task automatic loss(input real duration_ps);
    link_down = 1'b1;
    rx_sync_o = 1'b0;
    wait_fs(longint'(duration_ps * 1000.0));
    relock();
  endtask

  initial begin
    seed = plant_seed(SEED);
    link_down = 1'b1;
    wait_boundary = 1'b1;
    in_frame_tx = 1'b0;
    in_frame_rx = 1'b0;
    cut_frame = 1'b0;
    frames_in = 0;
    frames_corrupted = 0;
    frames_out = 0;
    last_msg_type = '0;
    rx_clk_o = 1'b0;
    rx_data_o = '0;
    rx_dv_o = '0;
    rx_er_o = '0;
    rx_sync_o = 1'b0;

    // a testbench sets its knobs at time zero, so the first draw waits for them
    wait_fs(1000);
    draw_slide();

    // first lock once the far clock has crossed the link
    wait_fs(delay_fs() + longint'(LOCK_WAIT_PS * 1000.0));
    wait_boundary = 1'b1;
    link_down = 1'b0;
    rx_sync_o = 1'b1;
  end

  // far end rising edge
  always @(posedge far_clk_i) begin
    edge_t e;
    e.time_fs = now_fs() + flight_fs();
    e.level = 1'b1;
    e.data = '0;
    e.en = '0;
    e.er = '0;
    pending.push_back(e);
    ->pushed;
  end

  // the word launched at the last far rising edge is stable at the falling edge
  always @(negedge far_clk_i) begin
    edge_t e;
    e.time_fs = now_fs() + flight_fs();
    e.level = 1'b0;
    e.data = far_tx_data_i;
    e.en = far_tx_en_i;
    e.er = far_tx_er_i;

    if (e.en != 2'b00) begin
      if (!in_frame_tx) begin
        in_frame_tx = 1'b1;
        word_tx = 0;
        frames_in = frames_in + 1;
        corrupt_frame = ($unsigned($random(seed)) % 1000000) < integer'(corrupt_rate * 1.0e6);
        corrupt_word = 5 + $unsigned($random(seed)) % 25;
        corrupt_bit = $unsigned($random(seed)) % 16;
        if (corrupt_frame) frames_corrupted = frames_corrupted + 1;
      end
      // flip one bit of a full word after the sfd, so only the fcs can tell
      if (corrupt_frame && word_tx == corrupt_word && e.en == 2'b11) begin
        e.data[corrupt_bit] = ~e.data[corrupt_bit];
        corrupt_frame = 1'b0;
      end
      word_tx = word_tx + 1;
    end else begin
      in_frame_tx = 1'b0;
    end

    pending.push_back(e);
    ->pushed;
  end

  // receive side frame bookkeeping for the testbench
  task automatic note_rx(input logic [15:0] data, input logic [1:0] dv);
    if (dv != 2'b00) begin
      if (!in_frame_rx) frame_octets.delete();
      in_frame_rx = 1'b1;
      if (dv[0]) frame_octets.push_back(data[7:0]);
      if (dv[1]) frame_octets.push_back(data[15:8]);
    end else if (in_frame_rx) begin
      in_frame_rx = 1'b0;
      frames_out  = frames_out + 1;
      // preamble and sfd are 8 octets, the message type follows the 14-octet header
      if (frame_octets.size() > 53) begin
        last_msg_type = frame_octets[22][3:0];
        last_seq = {frame_octets[52], frame_octets[53]};
      end
      ->frame_out;
    end
  endtask

  // recovered clock and data, delayed by the whole link
  task automatic apply(input edge_t e);
    logic [15:0] data;
    logic [ 1:0] dv;
    logic [ 1:0] er;
    rx_clk_o = e.level;
    if (e.level == 1'b0) begin
      data = e.data;
      dv   = e.en;
      er   = e.er;
      if (link_down) begin
        // a frame cut by the loss ends with an error word
        if (in_frame_rx && !cut_frame) begin
          dv = 2'b11;
          er = 2'b11;
          cut_frame = 1'b1;
        end else begin
          data = '0;
          dv   = '0;
          er   = '0;
        end
      end else begin
        cut_frame = 1'b0;
        // after sync the pcs waits for the start of a frame
        if (wait_boundary) begin
          if (e.en == 2'b00) wait_boundary = 1'b0;
          data = '0;
          dv   = '0;
          er   = '0;
        end
      end
      rx_data_o = data;
      rx_dv_o   = dv;
      rx_er_o   = er;
      note_rx(data, dv);
    end
  endtask

  initial begin
    edge_t e;
    forever begin
      if (pending.size() == 0) begin
        @(pushed);
      end else if (pending[0].time_fs + rx_fs > now_fs()) begin
        wait_until_fs(pending[0].time_fs + rx_fs);
      end else begin
        // edges overtaken by a shorter receive delay after relock collapse into one
        e = pending.pop_front();
        while (pending.size() != 0 && pending[0].time_fs + rx_fs <= now_fs())
        e = pending.pop_front();
        apply(e);
      end
    end
  end

endmodule
