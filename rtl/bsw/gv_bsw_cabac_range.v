// CABAC range update of each step, and the shift and addend it makes of codILow
module gv_bsw_cabac_range (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         go,

    input  wire         step_valid,
    input  wire [1:0]   step_kind,
    input  wire [15:0]  step_bins,
    input  wire [4:0]   step_tail,
    input  wire [3:0]   step_used,
    input  wire [3:0]   step_lps,
    input  wire [127:0] step_range,
    input  wire [143:0] step_norm,
    input  wire [47:0]  step_shift,

    output reg          add_valid,
    output reg  [5:0]   add_shift,    // codILow is shifted left by this
    output reg  [52:0]  add_value,    // then this is added
    output reg          add_flush,    // terminate bin 1: flush, then a new engine
    output reg          add_restart,  // slice start
    output wire [8:0]   range,        // codIRange between steps
    output wire         busy
);

    localparam KIND_CTX    = 2'd0;
    localparam KIND_TERM   = 2'd2;
    localparam KIND_START  = 2'd3;

    reg [8:0] range_reg;

    assign range = range_reg;

    // DECISION CHAIN
    wire [8:0]  chain_range [0:4];
    wire [35:0] decision_add;
    wire [11:0] decision_shift;

    assign chain_range[0] = range_reg;

    genvar i;
    generate
        for (i = 0; i < 4; i = i + 1) begin : g_bin
            wire [1:0] quarter = chain_range[i][7:6];
            wire [7:0] lps_range = step_range[32*i + 8*quarter +: 8];
            wire [8:0] mps_range = chain_range[i] - {1'b0, lps_range};

            assign chain_range[i+1] = !step_used[i] ? chain_range[i] :
                                      step_lps[i]   ? step_norm[36*i + 9*quarter +: 9] :
                                      mps_range[8]  ? mps_range : {mps_range[7:0], 1'b0};
            assign decision_add[9*i +: 9]   = (step_used[i] && step_lps[i]) ? mps_range : 9'd0;
            assign decision_shift[3*i +: 3] = !step_used[i] ? 3'd0 :
                                              step_lps[i]   ? step_shift[12*i + 3*quarter +: 3] :
                                              {2'b00, !mps_range[8]};
        end
    endgenerate

    // TERMINATE
    wire [8:0] term_range = range_reg - 9'd2;
    wire       term_one   = step_bins[0];

    // BYPASS VALUE, first bin most significant
    // A bypass entry and the tail of a level are the same bins, coded on the range that the
    // context bins of the step leave.
    reg [15:0] reversed;
    integer b;
    always @(*) begin
        for (b = 0; b < 16; b = b + 1) begin
            reversed[15-b] = step_bins[b];
        end
    end
    wire [15:0] bypass_value = reversed >> (5'd16 - step_tail);

    // RANGE REGISTER
    always @(posedge clk) begin
        if (!rst_n) begin
            range_reg <= 9'd510;
        end else if (go && step_valid) begin
            case (step_kind)
                KIND_CTX:  range_reg <= chain_range[4];
                KIND_TERM: range_reg <= term_one ? 9'd510 :
                                        term_range[8] ? term_range : {term_range[7:0], 1'b0};
                KIND_START: range_reg <= 9'd510;
                default:   range_reg <= range_reg;
            endcase
        end
    end

    // STEP TERMS
    reg        term_valid_reg;
    reg        term_flush_reg;
    reg        term_restart_reg;
    reg [35:0] term_add_reg;
    reg [11:0] term_shift_reg;
    reg [8:0]  term_range_reg;
    reg [15:0] term_value_reg;
    reg [4:0]  term_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            term_valid_reg <= 1'b0;
        end else if (go) begin
            term_valid_reg <= step_valid;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            term_flush_reg   <= (step_kind == KIND_TERM) && term_one;
            term_restart_reg <= (step_kind == KIND_START);
            term_range_reg   <= chain_range[4];
            term_value_reg   <= bypass_value;
            term_count_reg   <= step_tail;
            if (step_kind == KIND_TERM) begin
                term_add_reg   <= {27'd0, term_one ? term_range : 9'd0};
                term_shift_reg <= {9'd0, term_one ? 3'd7 : {2'b00, !term_range[8]}};
            end else if (step_kind == KIND_CTX) begin
                term_add_reg   <= decision_add;
                term_shift_reg <= decision_shift;
            end else begin
                term_add_reg   <= 36'd0;
                term_shift_reg <= 12'd0;
            end
        end
    end

    // SHIFT AND ADDEND OF THE STEP
    // Bin i adds its term before its own shift, the shifts of the bins after it and the bypass bins.
    wire [5:0] after3 = {1'b0, term_count_reg} + {3'b000, term_shift_reg[11:9]};
    wire [5:0] after2 = after3 + {3'b000, term_shift_reg[8:6]};
    wire [5:0] after1 = after2 + {3'b000, term_shift_reg[5:3]};
    wire [5:0] after0 = after1 + {3'b000, term_shift_reg[2:0]};

    wire [52:0] decision_value = ({44'd0, term_add_reg[8:0]}   << after0) +
                                 ({44'd0, term_add_reg[17:9]}  << after1) +
                                 ({44'd0, term_add_reg[26:18]} << after2) +
                                 ({44'd0, term_add_reg[35:27]} << after3);
    wire [24:0] bypass_product = term_range_reg * term_value_reg;

    assign busy = term_valid_reg || add_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            add_valid <= 1'b0;
        end else if (go) begin
            add_valid <= term_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            add_shift   <= after0;
            add_value   <= decision_value + {28'd0, bypass_product};
            add_flush   <= term_flush_reg;
            add_restart <= term_restart_reg;
        end
    end

endmodule
