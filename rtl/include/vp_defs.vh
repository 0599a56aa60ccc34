// time of day
localparam integer VP_SEC_W = 48;
localparam integer VP_NS_W = 30;
localparam integer VP_FRAC_W = 16;
localparam integer VP_TS_W = VP_SEC_W + VP_NS_W + VP_FRAC_W;
localparam integer VP_TS_SEC_LSB = VP_NS_W + VP_FRAC_W;
localparam integer VP_TS_NS_LSB = VP_FRAC_W;
localparam integer VP_NS_PER_CYCLE = 16;
localparam [VP_NS_W-1:0] VP_NS_PER_SEC = 30'd1000000000;

// signed differences in 2^-16 ns
localparam integer VP_DIFF_W = 64;
localparam integer VP_SUB_W = 48;
localparam integer VP_CYCLE_SUB_W = 20;
localparam integer VP_TRIM_W = 32;

// epochs and frame numbers
localparam integer VP_EPOCH_W = 8;
localparam integer VP_FNUM_W = 4;

// ddmtd
localparam integer VP_TAG_W = 24;
localparam integer VP_PER_W = 24;
localparam integer VP_AVG_FRAC_W = 4;
localparam integer VP_HYST_W = 8;

// stamp phase limits: age 3N, slope N/256, deviation N/4, calm run 6(N+1)
localparam integer VP_STAMP_AGE_BEATS = 3;
localparam integer VP_STAMP_SLOPE_SHIFT = 8;
localparam integer VP_STAMP_DEV_SHIFT = 2;
localparam integer VP_STAMP_CALM_BEATS = 6;
localparam integer VP_STAMP_CALM_RECORDS = 2;
localparam integer VP_STAMP_CALM_REC_W = 2;

// oscillator control
localparam integer VP_DAC_W = 16;
localparam integer VP_SPI_DIV_W = 8;
localparam integer VP_TAU_W = 5;

// servo arithmetic
localparam integer VP_INTEG_W = 40;
localparam integer VP_GAIN_MANT_W = 16;
localparam integer VP_GAIN_SHIFT_W = 6;
localparam integer VP_GAIN_W = VP_GAIN_MANT_W + VP_GAIN_SHIFT_W;

// calibration
localparam integer VP_DELAY_W = 32;
localparam integer VP_ALPHA_W = 32;
localparam integer VP_RATIO_W = 34;
localparam integer VP_SLIDE_W = 5;
localparam integer VP_MEDIAN_W = 4;
localparam integer VP_UI_SUB = 52429;

// receive stream end status
localparam integer VP_RXST_W = 3;
localparam [VP_RXST_W-1:0] VP_RXST_GOOD = 3'd0;
localparam [VP_RXST_W-1:0] VP_RXST_FCS = 3'd1;
localparam [VP_RXST_W-1:0] VP_RXST_PHY = 3'd2;
localparam [VP_RXST_W-1:0] VP_RXST_RUNT = 3'd3;
localparam [VP_RXST_W-1:0] VP_RXST_GIANT = 3'd4;
localparam [VP_RXST_W-1:0] VP_RXST_OVERFLOW = 3'd5;

// transmit message tags
localparam integer VP_TXTAG_W = 3;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_SYNC = 3'd0;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_DELAY_REQ = 3'd1;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_FOLLOW_UP = 3'd2;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_DELAY_RESP = 3'd3;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_ANNOUNCE = 3'd4;
localparam [VP_TXTAG_W-1:0] VP_TXTAG_SIGNALING = 3'd5;

// frame limits in octets, without preamble, with fcs
localparam integer VP_MIN_FRAME = 64;
localparam integer VP_MAX_FRAME = 1522;
localparam integer VP_IFG_OCTETS = 12;
