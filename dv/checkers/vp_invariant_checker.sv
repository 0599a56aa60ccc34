package vp_invariant_pkg;

  localparam longint SUB_PER_SEC = 64'd1_000_000_000 * 64'd65536;
  localparam longint INC_MIN = 64'd1 << 19;
  localparam longint INC_MAX = 64'd3 << 19;

  // from one time to the next, counted forward modulo 2^48 seconds
  function automatic logic signed [127:0] tod_forward(input logic signed [127:0] from,
                                                      input logic signed [127:0] to);
    logic signed [127:0] modulus;
    logic signed [127:0] result;
    modulus = $signed({64'd0, SUB_PER_SEC}) * (128'sd1 <<< 48);
    result  = (to - from) % modulus;
    if (result < 0) result = result + modulus;
    return result;
  endfunction

  // A move to a smaller time is legal only as the wrap of the seconds by less than
  // the largest increment. A move to a larger time that is more than half the
  // range goes backward through the wrap and is not legal either.
  function automatic bit tod_no_backward(input logic signed [127:0] from,
                                         input logic signed [127:0] to);
    logic signed [127:0] forward;
    forward = tod_forward(from, to);
    if (forward == 0) return 1'b0;
    if (to > from) return forward < $signed({64'd0, SUB_PER_SEC}) * (128'sd1 <<< 47);
    return forward < INC_MAX;
  endfunction

endpackage

// time of day invariant
module vp_tod_invariant_checker (
    input wire        clk_i,
    input wire        rst_n_i,
    input wire [47:0] tod_sec_i,
    input wire [29:0] tod_ns_i,
    input wire [15:0] tod_frac_i,
    input wire [ 7:0] tod_step_epoch_i,
    input wire        tod_stepped_i,
    input wire        srv_step_req_i,
    input wire [47:0] srv_step_sec_i,
    input wire [47:0] srv_step_sub_i,
    input wire        srv_step_ack_i,
    input wire        sw_set_req_i,
    input wire [47:0] sw_set_sec_i,
    input wire [29:0] sw_set_ns_i,
    input wire        sw_step_req_i,
    input wire [47:0] sw_step_sec_i,
    input wire [47:0] sw_step_sub_i
);

  import vp_invariant_pkg::*;

  localparam int MAX_LATENCY = 4;

  typedef enum int {
    SET,
    SOFT_STEP,
    SERVO_STEP
  } kind_t;

  typedef struct {
    kind_t               kind;
    longint              cycle;
    logic signed [127:0] amount;
    logic [47:0]         set_sec;
    logic [29:0]         set_ns;
  } command_t;

  command_t            waiting      [$];
  logic signed [127:0] time_now;
  logic signed [127:0] time_last;
  logic signed [127:0] delta;
  logic signed [127:0] modulus;
  logic                last_valid;
  logic        [  7:0] epoch_last;
  logic                servo_taken;
  longint              cycle;
  longint              steps_seen;

  // flops start random, so nothing is checked before the first reset
  logic                armed = 1'b0;

  always @(posedge clk_i) if (!rst_n_i) armed <= 1'b1;

  // whole time in 2^-16 ns
  function automatic logic signed [127:0] whole(input logic [47:0] sec, input logic [29:0] ns,
                                                input logic [15:0] frac);
    return $signed({80'd0, sec}) * $signed({64'd0, SUB_PER_SEC}) +
        $signed({98'd0, ns}) * 128'sd65536 + $signed({112'd0, frac});
  endfunction

  function automatic logic signed [127:0] step_amount(input logic [47:0] sec,
                                                      input logic [47:0] sub);
    logic signed [127:0] u;
    logic signed [127:0] limit;
    u = $signed({{80{sub[47]}}, sub});
    limit = $signed({64'd0, SUB_PER_SEC}) - 1;
    if (u > limit) u = limit;
    if (u < -limit) u = -limit;
    return $signed({{80{sec[47]}}, sec}) * $signed({64'd0, SUB_PER_SEC}) + u;
  endfunction

  // difference modulo 2^48 seconds, read as signed
  function automatic logic signed [127:0] wrap_time(input logic signed [127:0] value);
    logic signed [127:0] result;
    result = value % modulus;
    if (result < 0) result = result + modulus;
    if (result >= modulus / 2) result = result - modulus;
    return result;
  endfunction

  // A software request replaces a waiting one of its own kind, unless that one
  // is the oldest, which is applied in this cycle.
  function automatic void replace_waiting(input kind_t kind);
    for (int i = 1; i < waiting.size(); i++) begin
      if (waiting[i].kind == kind) begin
        waiting.delete(i);
        return;
      end
    end
  endfunction

  initial modulus = $signed({64'd0, SUB_PER_SEC}) * (128'sd1 <<< 48);

  assign time_now = whole(tod_sec_i, tod_ns_i, tod_frac_i);

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      waiting.delete();
      last_valid  <= 1'b0;
      servo_taken <= 1'b0;
      cycle       <= 0;
      steps_seen  <= 0;
    end else if (armed) begin
      command_t command;
      cycle <= cycle + 1;

      // the applied command, oldest first
      if (tod_stepped_i) begin
        steps_seen <= steps_seen + 1;
        if (waiting.size() == 0) begin
          $error("tod: time stepped at %0d.%09d with no step or set waiting", tod_sec_i, tod_ns_i);
        end else begin
          command = waiting.pop_front();
          if (cycle - command.cycle < 2 || cycle - command.cycle > MAX_LATENCY)
            $error("tod: command applied %0d cycles after its request", cycle - command.cycle);
          if (command.kind == SET) begin
            if (time_now != whole(command.set_sec, command.set_ns, 16'd0))
              $error(
                  "tod: set to %0d.%09d gave %0d.%09d",
                  command.set_sec,
                  command.set_ns,
                  tod_sec_i,
                  tod_ns_i
              );
          end else if (last_valid) begin
            delta = wrap_time(time_now - time_last - command.amount);
            if (delta < INC_MIN || delta >= INC_MAX)
              $error(
                  "tod: step of %0d units moved the time by %0d units beside the increment",
                  command.amount,
                  time_now - time_last
              );
          end
          if ((command.kind == SERVO_STEP) != srv_step_ack_i)
            $error(
                "tod: servo acknowledge %b for a command of kind %0d", srv_step_ack_i, command.kind
            );
        end
        if (srv_step_ack_i) servo_taken <= 1'b0;
      end else begin
        if (srv_step_ack_i) $error("tod: servo acknowledge without a new time");
        if (last_valid) begin
          delta = tod_forward(time_last, time_now);
          if (delta < INC_MIN || delta >= INC_MAX)
            $error(
                "tod: time moved by %0d units with no step (from %0d.%09d to %0d.%09d)",
                delta,
                time_last / SUB_PER_SEC,
                (time_last % SUB_PER_SEC) >>> 16,
                tod_sec_i,
                tod_ns_i
            );
        end
      end

      // requests in the order vp_tod takes them in one cycle
      if (sw_set_req_i) begin
        replace_waiting(SET);
        command.kind = SET;
        command.cycle = cycle;
        command.amount = '0;
        command.set_sec = sw_set_sec_i;
        command.set_ns = sw_set_ns_i;
        if (sw_set_ns_i >= 30'd1_000_000_000) begin
          command.set_sec = sw_set_sec_i + 1;
          command.set_ns  = sw_set_ns_i - 30'd1_000_000_000;
        end
        waiting.push_back(command);
      end
      if (sw_step_req_i) begin
        replace_waiting(SOFT_STEP);
        command.kind   = SOFT_STEP;
        command.cycle  = cycle;
        command.amount = step_amount(sw_step_sec_i, sw_step_sub_i);
        waiting.push_back(command);
      end
      if (srv_step_req_i && !servo_taken && !srv_step_ack_i) begin
        command.kind   = SERVO_STEP;
        command.cycle  = cycle;
        command.amount = step_amount(srv_step_sec_i, srv_step_sub_i);
        waiting.push_back(command);
        servo_taken <= 1'b1;
      end

      time_last  <= time_now;
      epoch_last <= tod_step_epoch_i;
      last_valid <= 1'b1;
    end
  end

  property p_ns_below_second;
    @(posedge clk_i) disable iff (!rst_n_i || !armed) tod_ns_i < 30'd1_000_000_000;
  endproperty

  property p_epoch_counts_steps;
    @(posedge clk_i) disable iff (!rst_n_i || !armed)
      last_valid |-> (tod_step_epoch_i == epoch_last + (tod_stepped_i ? 8'd1 : 8'd0));
  endproperty

  property p_ack_is_stepped;
    @(posedge clk_i) disable iff (!rst_n_i || !armed) srv_step_ack_i |-> tod_stepped_i;
  endproperty

  property p_no_backward_time;
    @(posedge clk_i) disable iff (!rst_n_i || !armed)
      (last_valid && !tod_stepped_i) |-> tod_no_backward(
        time_last, time_now
    );
  endproperty

  a_ns_below_second :
  assert property (p_ns_below_second);
  a_epoch_counts_steps :
  assert property (p_epoch_counts_steps);
  a_ack_is_stepped :
  assert property (p_ack_is_stepped);
  a_no_backward_time :
  assert property (p_no_backward_time);

endmodule

// exchange record invariant
module vp_record_invariant_checker (
    input wire        clk_i,
    input wire        rst_n_i,
    input wire        rec_valid_i,
    input wire        rec_ready_i,
    input wire [93:0] rec_t1_i,
    input wire [93:0] rec_t2_i,
    input wire [93:0] rec_t3_i,
    input wire [93:0] rec_t4_i,
    input wire [63:0] rec_cf_ms_i,
    input wire [63:0] rec_cf_sm_i,
    input wire [31:0] rec_peer_dtx_i,
    input wire [31:0] rec_peer_drx_i,
    input wire [ 4:0] rec_peer_slide_i,
    input wire [15:0] rec_seq_i,
    input wire        rx_valid_i,
    input wire [15:0] rx_data_i,
    input wire        rx_sof_i,
    input wire        rx_eof_i,
    input wire        accepted_i,
    input wire        released_i,
    input wire        master_valid_i,
    input wire        master_restart_i,
    input wire        cal_valid_i,
    input wire        cal_reject_i
);

  localparam longint SUB_PER_SEC = 64'd1_000_000_000 * 64'd65536;

  // frame words of messageType (PTP offset 0) and sequenceId (PTP offset 30)
  localparam int TYPE_WORD = 7;
  localparam int SEQ_WORD = 22;
  localparam logic [3:0] TYPE_SYNC = 4'h0;

  logic               taken;
  logic               seq_valid;
  logic        [15:0] seq_last;
  logic               in_progress;
  longint             records;
  longint             results;
  logic signed [63:0] slave_span;
  logic               armed = 1'b0;

  // receive stream parse, so that the checker knows every accepted Sync
  logic               frame_open;
  int unsigned        word_index;
  int unsigned        word_now;
  logic        [ 3:0] frame_type;
  logic        [15:0] frame_seq;
  logic        [ 3:0] type_now;
  logic        [15:0] seq_now;
  logic               sync_end     [2];
  logic        [15:0] sync_end_seq [2];

  always @(posedge clk_i) if (!rst_n_i) armed <= 1'b1;

  // d(a, b) of the calibration arithmetic, modulo 2^64
  function automatic logic signed [63:0] diff(input logic [93:0] a, input logic [93:0] b);
    logic [63:0] seconds;
    logic [63:0] sub_a;
    logic [63:0] sub_b;
    seconds = {16'd0, a[93:46] - b[93:46]};
    sub_a   = {34'd0, a[45:16]} * 64'd65536 + {48'd0, a[15:0]};
    sub_b   = {34'd0, b[45:16]} * 64'd65536 + {48'd0, b[15:0]};
    return $signed(seconds * SUB_PER_SEC + sub_a - sub_b);
  endfunction

  function automatic logic stamp_ok(input logic [93:0] stamp);
    return stamp[45:16] < 30'd1_000_000_000;
  endfunction

  // sequence order of Protocol engine, Receive checks
  function automatic logic newer(input logic [15:0] a, input logic [15:0] b);
    return 16'(a - b) inside {[16'd1 : 16'h7FFF]};
  endfunction

  assign taken = rec_valid_i && rec_ready_i;
  assign slave_span = diff(rec_t3_i, rec_t2_i);

  assign word_now = rx_sof_i ? 0 : word_index;
  assign type_now = (word_now == TYPE_WORD) ? rx_data_i[3:0] : frame_type;
  assign seq_now = (word_now == SEQ_WORD) ? {rx_data_i[7:0], rx_data_i[15:8]} : frame_seq;

  // the result of a frame comes two cycles after its eof word
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frame_open  <= 1'b0;
      word_index  <= 0;
      sync_end[0] <= 1'b0;
      sync_end[1] <= 1'b0;
    end else begin
      sync_end[0] <= 1'b0;
      if (rx_valid_i && (frame_open || rx_sof_i)) begin
        frame_open <= !rx_eof_i;
        word_index <= word_now + 1;
        frame_type <= type_now;
        frame_seq <= seq_now;
        sync_end[0] <= rx_eof_i && word_now > SEQ_WORD && type_now == TYPE_SYNC;
        sync_end_seq[0] <= seq_now;
      end
      sync_end[1]     <= sync_end[0];
      sync_end_seq[1] <= sync_end_seq[0];
    end
  end

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seq_valid   <= 1'b0;
      in_progress <= 1'b0;
      records     <= 0;
      results     <= 0;
    end else if (armed) begin
      // a release is in sequence order unless the last release was cleared
      if (released_i) begin
        if (!rec_valid_i) $error("record: release %0d with no record offered", rec_seq_i);
        if (seq_valid && !newer(rec_seq_i, seq_last))
          $error("record: sequenceId %0d released after %0d", rec_seq_i, seq_last);
        seq_last  <= rec_seq_i;
        seq_valid <= 1'b1;
      end

      // an accepted Sync not newer than the last release clears it
      if (sync_end[1] && accepted_i && seq_valid && !newer(sync_end_seq[1], seq_last))
        seq_valid <= 1'b0;

      if (taken) begin
        if (!stamp_ok(
                rec_t1_i
            ) || !stamp_ok(
                rec_t2_i
            ) || !stamp_ok(
                rec_t3_i
            ) || !stamp_ok(
                rec_t4_i
            ))
          $error("record %0d: a stamp has nanoseconds of 10^9 or more", rec_seq_i);
        if (rec_t1_i[15:0] != 16'd0 || rec_t4_i[15:0] != 16'd0)
          $error("record %0d: t1 or t4 carries a fraction", rec_seq_i);
        if (slave_span <= 0 || slave_span >= $signed(SUB_PER_SEC))
          $error("record %0d: t3 - t2 is %0d units", rec_seq_i, slave_span);
        records <= records + 1;
      end

      // a new master or a restart begins a new sequence
      if (!master_valid_i || master_restart_i) seq_valid <= 1'b0;

      if (cal_valid_i || cal_reject_i) begin
        results <= results + 1;
        if (!in_progress && !taken) $error("record: a calibration result with no record taken");
      end
      if (taken) in_progress <= 1'b1;
      else if (cal_valid_i || cal_reject_i) in_progress <= 1'b0;
    end
  end

  property p_record_held;
    @(posedge clk_i) disable iff (!rst_n_i || !armed)
      (rec_valid_i && !rec_ready_i) |=> rec_valid_i && $stable(
        {rec_t1_i, rec_t2_i, rec_t3_i, rec_t4_i, rec_cf_ms_i, rec_cf_sm_i, rec_peer_dtx_i,
           rec_peer_drx_i, rec_peer_slide_i, rec_seq_i}
    );
  endproperty

  property p_one_answer;
    @(posedge clk_i) disable iff (!rst_n_i || !armed) !(cal_valid_i && cal_reject_i);
  endproperty

  property p_no_record_while_busy;
    @(posedge clk_i) disable iff (!rst_n_i || !armed)
      in_progress && !(cal_valid_i || cal_reject_i) |-> !rec_ready_i;
  endproperty

  a_record_held :
  assert property (p_record_held);
  a_one_answer :
  assert property (p_one_answer);
  a_no_record_while_busy :
  assert property (p_no_record_while_busy);

endmodule

// dac code invariant of one channel
module vp_dac_invariant_checker #(
    parameter logic  [15:0] NOMINAL = 16'h8000,
    parameter string        NAME    = "dac"
) (
    input wire        clk_i,
    input wire        rst_por_n_i,
    input wire        rst_ref_n_i,
    input wire        sclk_i,
    input wire        cs_n_i,
    input wire        mosi_i,
    input wire [ 1:0] mode_i,
    input wire [15:0] min_i,
    input wire [15:0] max_i,
    input wire [15:0] slew_i,
    input wire [15:0] last_i
);

  logic          sclk_last;
  logic          cs_n_last;
  logic   [15:0] shift;
  integer        bits;
  logic   [ 1:0] mode;
  logic   [15:0] frame_min;
  logic   [15:0] frame_max;
  logic   [15:0] frame_slew;
  logic   [15:0] code_last;
  logic          frame_end;
  logic   [15:0] code;
  longint        frames;
  logic          armed = 1'b0;

  // mode, minimum, maximum and slew as the limit stage reads them
  logic   [49:0] cfg_copy;
  logic   [49:0] cfg_taken    [2];
  logic   [ 1:0] taken_mode;
  logic   [15:0] taken_min;
  logic   [15:0] taken_max;
  logic   [15:0] taken_slew;

  always @(posedge clk_i) if (!rst_por_n_i) armed <= 1'b1;

  function automatic int distance(input logic [15:0] value, input logic [15:0] low,
                                  input logic [15:0] high);
    if (value < low) return int'(low) - int'(value);
    if (value > high) return int'(value) - int'(high);
    return 0;
  endfunction

  function automatic int step_of(input logic [15:0] from, input logic [15:0] to);
    return (to > from) ? int'(to) - int'(from) : int'(from) - int'(to);
  endfunction

  // the whole slew towards the clamp from a last code outside it, still outside
  function automatic bit towards(input logic [15:0] from, input logic [15:0] to,
                                 input logic [15:0] low, input logic [15:0] high,
                                 input logic [15:0] slew);
    if (from > high) return int'(to) == int'(from) - int'(slew) && to > high;
    if (from < low) return int'(to) == int'(from) + int'(slew) && to < low;
    return 1'b0;
  endfunction

  // The copies load while the ref domain is up, and the code is limited two
  // cycles before chip select is seen low.
  always @(posedge clk_i) begin
    if (rst_ref_n_i) cfg_copy <= {mode_i, min_i, max_i, slew_i};
    cfg_taken[0] <= cfg_copy;
    cfg_taken[1] <= cfg_taken[0];
  end

  assign {taken_mode, taken_min, taken_max, taken_slew} = cfg_taken[1];

  // the pins are flops of the ref clock, so sampling them there sees every edge
  always @(posedge clk_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      sclk_last <= 1'b0;
      cs_n_last <= 1'b1;
      bits      <= 0;
      frame_end <= 1'b0;
      code_last <= NOMINAL;
      frames    <= 0;
    end else if (armed) begin
      frame_end <= 1'b0;
      sclk_last <= sclk_i;
      cs_n_last <= cs_n_i;
      if (cs_n_last && !cs_n_i) begin
        bits <= 0;
        mode <= taken_mode;
        // a minimum above the maximum clamps every request to the maximum
        frame_min <= (taken_min > taken_max) ? taken_max : taken_min;
        frame_max <= taken_max;
        frame_slew <= taken_slew;
        if (sclk_i != taken_mode[1])
          $error("%s: sclk not at its idle level when a frame starts", NAME);
      end else if (!cs_n_i && sclk_i != sclk_last && sclk_i == (mode[1] == mode[0])) begin
        shift <= {shift[14:0], mosi_i};
        bits  <= bits + 1;
      end
      if (!cs_n_last && cs_n_i) begin
        frame_end <= 1'b1;
        code <= shift;
        if (bits != 16) $error("%s: frame of %0d bits", NAME, bits);
      end
      if (frame_end) begin
        code_last <= code;
        frames <= frames + 1;
      end
    end
  end

  property p_slew;
    @(posedge clk_i) disable iff (!rst_por_n_i || !armed) frame_end |-> step_of(
        code_last, code
    ) <= frame_slew;
  endproperty

  // inside the clamp, or moving towards it by the whole slew when the last code was outside
  property p_clamp;
    @(posedge clk_i) disable iff (!rst_por_n_i || !armed) frame_end |-> distance(
        code, frame_min, frame_max
    ) == 0 || towards(
        code_last, code, frame_min, frame_max, frame_slew
    );
  endproperty

  property p_last_reported;
    @(posedge clk_i) disable iff (!rst_por_n_i || !armed) frame_end |-> code == last_i;
  endproperty

  a_slew :
  assert property (p_slew)
  else $error("%s: code 0x%04h after 0x%04h, slew %0d", NAME, code, code_last, frame_slew);
  a_clamp :
  assert property (p_clamp)
  else $error("%s: code 0x%04h outside 0x%04h to 0x%04h", NAME, code, frame_min, frame_max);
  a_last_reported :
  assert property (p_last_reported)
  else $error("%s: sent 0x%04h, last code reported 0x%04h", NAME, code, last_i);

endmodule

module vp_osc_invariant_checker #(
    parameter logic [15:0] LOC_NOMINAL = 16'h8000,
    parameter logic [15:0] HLP_NOMINAL = 16'h8000
) (
    input wire        clk_i,
    input wire        rst_por_n_i,
    input wire        rst_ref_n_i,
    input wire [ 1:0] mode_i,
    input wire        loc_sclk_i,
    input wire        loc_cs_n_i,
    input wire        loc_mosi_i,
    input wire [15:0] loc_min_i,
    input wire [15:0] loc_max_i,
    input wire [15:0] loc_slew_i,
    input wire [15:0] loc_last_i,
    input wire        hlp_sclk_i,
    input wire        hlp_cs_n_i,
    input wire        hlp_mosi_i,
    input wire [15:0] hlp_min_i,
    input wire [15:0] hlp_max_i,
    input wire [15:0] hlp_slew_i,
    input wire [15:0] hlp_last_i
);

  vp_dac_invariant_checker #(
      .NOMINAL(LOC_NOMINAL),
      .NAME   ("local dac")
  ) u_loc (
      .clk_i      (clk_i),
      .rst_por_n_i(rst_por_n_i),
      .rst_ref_n_i(rst_ref_n_i),
      .sclk_i     (loc_sclk_i),
      .cs_n_i     (loc_cs_n_i),
      .mosi_i     (loc_mosi_i),
      .mode_i     (mode_i),
      .min_i      (loc_min_i),
      .max_i      (loc_max_i),
      .slew_i     (loc_slew_i),
      .last_i     (loc_last_i)
  );

  vp_dac_invariant_checker #(
      .NOMINAL(HLP_NOMINAL),
      .NAME   ("helper dac")
  ) u_hlp (
      .clk_i      (clk_i),
      .rst_por_n_i(rst_por_n_i),
      .rst_ref_n_i(rst_ref_n_i),
      .sclk_i     (hlp_sclk_i),
      .cs_n_i     (hlp_cs_n_i),
      .mosi_i     (hlp_mosi_i),
      .mode_i     (mode_i),
      .min_i      (hlp_min_i),
      .max_i      (hlp_max_i),
      .slew_i     (hlp_slew_i),
      .last_i     (hlp_last_i)
  );

endmodule

bind vp_tod vp_tod_invariant_checker u_tod_invariant (
    .clk_i           (clk_ref_i),
    .rst_n_i         (rst_ref_n_i),
    .tod_sec_i       (tod_sec_o),
    .tod_ns_i        (tod_ns_o),
    .tod_frac_i      (tod_frac_o),
    .tod_step_epoch_i(tod_step_epoch_o),
    .tod_stepped_i   (tod_stepped_o),
    .srv_step_req_i  (srv_step_req_i),
    .srv_step_sec_i  (srv_step_sec_i),
    .srv_step_sub_i  (srv_step_sub_i),
    .srv_step_ack_i  (srv_step_ack_o),
    .sw_set_req_i    (sw_set_req_i),
    .sw_set_sec_i    (sw_set_sec_i),
    .sw_set_ns_i     (sw_set_ns_i),
    .sw_step_req_i   (sw_step_req_i),
    .sw_step_sec_i   (sw_step_sec_i),
    .sw_step_sub_i   (sw_step_sub_i)
);

bind vp_top vp_record_invariant_checker u_record_invariant (
    .clk_i           (clk_ref_i),
    .rst_n_i         (rst_ref_n),
    .rec_valid_i     (rec_valid),
    .rec_ready_i     (rec_ready),
    .rec_t1_i        (rec_t1),
    .rec_t2_i        (rec_t2),
    .rec_t3_i        (rec_t3),
    .rec_t4_i        (rec_t4),
    .rec_cf_ms_i     (rec_cf_ms),
    .rec_cf_sm_i     (rec_cf_sm),
    .rec_peer_dtx_i  (rec_peer_dtx),
    .rec_peer_drx_i  (rec_peer_drx),
    .rec_peer_slide_i(rec_peer_slide),
    .rec_seq_i       (rec_seq),
    .rx_valid_i      (rx_valid),
    .rx_data_i       (rx_data),
    .rx_sof_i        (rx_sof),
    .rx_eof_i        (rx_eof),
    .accepted_i      (ptp_evt[0]),
    .released_i      (ptp_evt[1]),
    .master_valid_i  (master_valid),
    .master_restart_i(ptp_evt[6]),
    .cal_valid_i     (cal_valid),
    .cal_reject_i    (cal_reject)
);

bind vp_osc vp_osc_invariant_checker #(
    .LOC_NOMINAL(VP_RST_LOC_NOMINAL),
    .HLP_NOMINAL(VP_RST_HLP_NOMINAL)
) u_osc_invariant (
    .clk_i      (clk_ref_i),
    .rst_por_n_i(rst_por_n_i),
    .rst_ref_n_i(rst_ref_n_i),
    .mode_i     (cfg_spi_mode_i),
    .loc_sclk_i (dac_loc_sclk_o),
    .loc_cs_n_i (dac_loc_cs_n_o),
    .loc_mosi_i (dac_loc_mosi_o),
    .loc_min_i  (cfg_loc_min_i),
    .loc_max_i  (cfg_loc_max_i),
    .loc_slew_i (cfg_loc_slew_i),
    .loc_last_i (loc_last_o),
    .hlp_sclk_i (dac_hlp_sclk_o),
    .hlp_cs_n_i (dac_hlp_cs_n_o),
    .hlp_mosi_i (dac_hlp_mosi_o),
    .hlp_min_i  (cfg_hlp_min_i),
    .hlp_max_i  (cfg_hlp_max_i),
    .hlp_slew_i (cfg_hlp_slew_i),
    .hlp_last_i (hlp_last_o)
);
