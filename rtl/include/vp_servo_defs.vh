// main state machine
localparam integer VP_SRV_STATE_W = 4;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_IDLE = 4'd0;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_WAIT_HELPER = 4'd1;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_FREQ = 4'd2;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_SETTLE = 4'd3;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_STEP = 4'd4;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_TRACK = 4'd5;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_HOLDOVER = 4'd6;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_RELOCK = 4'd7;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_FREE = 4'd8;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_EXT_FREQ = 4'd9;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_EXT_SETTLE = 4'd10;
localparam [VP_SRV_STATE_W-1:0] VP_SRV_EXT_STEP = 4'd11;

// helper state machine
localparam integer VP_HLP_STATE_W = 2;
localparam [VP_HLP_STATE_W-1:0] VP_HLP_OFF = 2'd0;
localparam [VP_HLP_STATE_W-1:0] VP_HLP_FREQ = 2'd1;
localparam [VP_HLP_STATE_W-1:0] VP_HLP_PHASE = 2'd2;
localparam [VP_HLP_STATE_W-1:0] VP_HLP_LOCKED = 2'd3;

// holdover causes
localparam integer VP_HOLD_LINK = 0;
localparam integer VP_HOLD_MASTER = 1;
localparam integer VP_HOLD_HELPER = 2;
localparam integer VP_HOLD_SLIP = 3;
localparam integer VP_HOLD_EXT = 4;
localparam integer VP_HOLD_W = 5;

// fixed counts
localparam integer VP_FREQ_HOLD = 8;
localparam integer VP_EXT_LOST_BEATS = 32;
localparam integer VP_UPDATE_CYCLES = 256;
localparam integer VP_EXT_PHASE_STEP = 25;
