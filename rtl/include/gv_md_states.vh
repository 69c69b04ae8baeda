// States and candidate phases of the mode decision sequence, included inside its modules
/* verilator lint_off UNUSEDPARAM */

// STATES
localparam [4:0] S_IDLE     = 5'd0;
localparam [4:0] S_LOAD     = 5'd1;
localparam [4:0] S_PREP     = 5'd2;
localparam [4:0] S_SKIP     = 5'd3;
localparam [4:0] S_PRED_RD  = 5'd4;
localparam [4:0] S_MVD      = 5'd5;
localparam [4:0] S_LDC      = 5'd6;
localparam [4:0] S_LBLK     = 5'd7;
localparam [4:0] S_CDC      = 5'd8;
localparam [4:0] S_CBLK     = 5'd9;
localparam [4:0] S_EVAL     = 5'd10;
localparam [4:0] S_CSATD    = 5'd11;
localparam [4:0] S_CSET     = 5'd12;
localparam [4:0] S_CEVAL    = 5'd13;
localparam [4:0] S_LSATD    = 5'd14;
localparam [4:0] S_LSET     = 5'd15;
localparam [4:0] S_I4WAIT   = 5'd16;
localparam [4:0] S_DRAIN    = 5'd17;
localparam [4:0] S_MBRATE   = 5'd18;
localparam [4:0] S_FINAL    = 5'd19;
localparam [4:0] S_WAIT_OUT = 5'd20;
localparam [4:0] S_COPY     = 5'd21;
localparam [4:0] S_DONE     = 5'd22;
localparam [4:0] S_ABORT    = 5'd23;

// CANDIDATE PHASES
localparam [2:0] PH_SKIP   = 3'd0;
localparam [2:0] PH_INTER  = 3'd1;
localparam [2:0] PH_CHROMA = 3'd2;
localparam [2:0] PH_I16    = 3'd3;
localparam [2:0] PH_I4     = 3'd4;

/* verilator lint_on UNUSEDPARAM */
