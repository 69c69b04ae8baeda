// State and element class encodings shared by the writer's sequencer and element former

/* verilator lint_off UNUSEDPARAM */
localparam [4:0] ST_IDLE     = 5'd0;
localparam [4:0] ST_DISPATCH = 5'd1;
localparam [4:0] ST_CLOSE    = 5'd2;
localparam [4:0] ST_TRAIL    = 5'd3;
localparam [4:0] ST_SPS      = 5'd4;
localparam [4:0] ST_PPS      = 5'd5;
localparam [4:0] ST_SLICE    = 5'd6;
localparam [4:0] ST_SKIP_RUN = 5'd7;
localparam [4:0] ST_MB_TYPE  = 5'd8;
localparam [4:0] ST_PCM_PAD  = 5'd9;
localparam [4:0] ST_PCM_READ = 5'd10;
localparam [4:0] ST_PCM_LOAD = 5'd11;
localparam [4:0] ST_PCM_LOW  = 5'd12;
localparam [4:0] ST_PCM_HIGH = 5'd13;
localparam [4:0] ST_SUB      = 5'd14;
localparam [4:0] ST_I4       = 5'd15;
localparam [4:0] ST_CHROMA   = 5'd16;
localparam [4:0] ST_MVD      = 5'd17;
localparam [4:0] ST_CBP      = 5'd18;
localparam [4:0] ST_DQP      = 5'd19;
localparam [4:0] ST_BLOCK    = 5'd20;
localparam [4:0] ST_BLOCK_WT = 5'd21;
localparam [4:0] ST_MB_END   = 5'd22;
localparam [4:0] ST_END      = 5'd23;

localparam [1:0] CL_NONE = 2'd0;
localparam [1:0] CL_MB   = 2'd1;
localparam [1:0] CL_END  = 2'd2;
/* verilator lint_on UNUSEDPARAM */
