// Shared widths and constants

// Port widths
localparam integer CH_W = 6;
localparam integer IN_W = 16;
localparam integer OUT_DATA_W = 24;
localparam integer OUT_USER_W = 10;
localparam integer APB_ADDR_W = 16;
localparam integer APB_DATA_W = 32;

// Datapath widths
localparam integer SAMP_W = 12;
localparam integer SYM_W = 12;
localparam integer SYMNUM_W = 16;
localparam integer EPOCH_W = 1;
localparam integer PHASE_W = 16;
localparam integer FREQ_W = 24;
localparam integer TNCO_W = 32;
localparam integer TNCO_FRAC_W = 30;
localparam integer LLR_W = 6;
localparam integer ROT_W = 10;
localparam integer SCALE_W = 16;
localparam integer COEF_W = 16;
localparam integer MF_TAPS = 33;
localparam integer MF_UNIQUE = 17;
localparam integer MF_SETS = 4;

// Loop and frame constants, in symbols
localparam integer LOOP_DELAY = 16;
localparam integer RING_DEPTH = 16;
localparam integer RING_IDX_W = 4;
localparam integer MF_DELAY = 8;
localparam integer STEP_MARGIN = 24;
localparam integer APPLY_MARGIN = 24;
localparam integer UW_MAX = 64;
localparam integer FRAME_W = 13;

// Shadow row of a channel, one word per register of its block from MODE on
localparam integer SHADOW_WORD_W = 32;
localparam integer SHADOW_ROW_WORDS = 10;
localparam integer SHADOW_ROW_W = SHADOW_ROW_WORDS * SHADOW_WORD_W;
localparam integer SHADOW_SPS_LSB = 32;
localparam integer RRC_SET_W = 2;

// Modulation codes
localparam [1:0] MOD_BPSK = 2'd0;
localparam [1:0] MOD_QPSK = 2'd1;
localparam [1:0] MOD_8PSK = 2'd2;

// Frame sync states
localparam [1:0] FS_SEARCH = 2'd0;
localparam [1:0] FS_VERIFY = 2'd1;
localparam [1:0] FS_LOCK = 2'd2;

// Carrier loop modes
localparam [1:0] CMODE_FREQ = 2'd0;
localparam [1:0] CMODE_PHASE_ACQ = 2'd1;
localparam [1:0] CMODE_PHASE_TRACK = 2'd2;
localparam [1:0] CMODE_HOLD = 2'd3;

// Configuration bus word index within a channel block
localparam integer CFG_WORD_W = 5;
localparam [4:0] CFGW_CTRL = 5'd0;
localparam [4:0] CFGW_MODE = 5'd1;
localparam [4:0] CFGW_SPS = 5'd2;
localparam [4:0] CFGW_FRAME = 5'd3;
localparam [4:0] CFGW_UW0 = 5'd4;
localparam [4:0] CFGW_UW1 = 5'd5;
localparam [4:0] CFGW_TLOOP = 5'd6;
localparam [4:0] CFGW_CLOOP = 5'd7;
localparam [4:0] CFGW_ACQ = 5'd8;
localparam [4:0] CFGW_AGC = 5'd9;
localparam [4:0] CFGW_THRESH = 5'd10;
localparam [4:0] CFGW_STATUS = 5'd16;
localparam [4:0] CFGW_FREQ = 5'd17;
localparam [4:0] CFGW_NOISE = 5'd18;
localparam [4:0] CFGW_AGC_GAIN = 5'd19;
localparam [4:0] CFGW_CNT_DROP_FRAMES = 5'd20;
localparam [4:0] CFGW_CNT_DROP_SYMBOLS = 5'd21;
localparam [4:0] CFGW_CNT_SLIPS = 5'd22;
localparam [4:0] CFGW_CNT_UW_MISSES = 5'd23;
localparam [4:0] CFGW_CNT_LOSS_OF_LOCK = 5'd24;
localparam [4:0] CFGW_CNT_SYMBOLS_OUT = 5'd25;
localparam [4:0] CFGW_CH_IRQ_STATUS = 5'd26;
localparam [4:0] CFGW_CH_IRQ_ENABLE = 5'd27;

// Register reset values
localparam [31:0] RST_MODE = 32'h0000_3301;
localparam [31:0] RST_SPS = 32'h1000_0000;
localparam [31:0] RST_FRAME = 32'h0020_0100;
localparam [31:0] RST_UW0 = 32'hD4F2_08B8;
localparam [31:0] RST_UW1 = 32'h7A68_7E0E;
localparam [31:0] RST_TLOOP = 32'h0B50_045D;
localparam [31:0] RST_CLOOP = 32'h114C_096F;
localparam [31:0] RST_ACQ = 32'h0021_0A51;
localparam [31:0] RST_AGC = 32'h0000_0270;
localparam [31:0] RST_THRESH = 32'h0000_40A0;
