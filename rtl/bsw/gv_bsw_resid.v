// CAVLC coder of one residual block, one coefficient a cycle
`include "gv_defs.vh"

module gv_bsw_resid (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   abort,

    input  wire                   start,
    input  wire                   start_buf,
    input  wire [`GV_BLK_W-1:0]   start_blk,
    input  wire signed [5:0]      start_nc,
    input  wire [4:0]             start_total,
    input  wire                   start_chroma_dc,
    input  wire                   start_ac,
    output wire                   idle,
    output wire                   done,
    output wire                   load,
    output wire [6:0]             load_len,

    output wire                   lvl_rd_en,
    output wire                   lvl_rd_buf,
    output wire [`GV_BLK_W-1:0]   lvl_rd_blk,
    input  wire [255:0]           lvl_rd_data,

    output reg                    elem_valid,
    input  wire                   elem_ready,
    output reg  [63:0]            elem_bits,
    output reg  [6:0]             elem_len
);

    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_LOAD = 2'd1;
    localparam [1:0] ST_COEF = 2'd2;
    localparam [1:0] ST_TAIL = 2'd3;

    localparam RUN_W = 48;

    reg [1:0]          state_reg;
    reg [1:0]          state_next;
    reg [2:0]          class_reg;       // coeff_token column
    reg                chroma_dc_reg;
    reg [4:0]          max_coeff_reg;
    reg [4:0]          total_reg;
    reg [255:0]        level_reg;
    reg [15:0]         mask_reg;        // nonzero levels not yet coded
    reg                first_reg;
    reg                in_ones_reg;     // still inside the trailing ones
    reg [1:0]          ones_reg;
    reg [2:0]          signs_reg;
    reg [2:0]          suffix_reg;
    reg [3:0]          zeros_reg;       // total_zeros
    reg [3:0]          left_reg;        // zerosLeft
    reg [RUN_W-1:0]    run_acc_reg;
    reg [5:0]          run_len_reg;

    // CLASS OF NC
    wire [2:0] start_class = start_chroma_dc    ? 3'd4 :
                             (start_nc < 6'sd2) ? 3'd0 :
                             (start_nc < 6'sd4) ? 3'd1 :
                             (start_nc < 6'sd8) ? 3'd2 : 3'd3;

    assign lvl_rd_en  = start && (state_reg == ST_IDLE) && !abort;
    assign lvl_rd_buf = start_buf;
    assign lvl_rd_blk = start_blk;
    assign idle       = (state_reg == ST_IDLE);

    // NONZERO MASK OF THE LOADED BLOCK
    reg [15:0] load_mask;
    integer    i;
    always @(*) begin
        for (i = 0; i < 16; i = i + 1) begin
            load_mask[i] = (lvl_rd_data[16*i +: 16] != 16'd0) && (i < max_coeff_reg);
        end
    end

    // HIGHEST AND NEXT NONZERO POSITION
    reg [3:0]  top_pos;
    reg [3:0]  low_pos;
    reg [15:0] rest_mask;
    integer    j;
    always @(*) begin
        top_pos = 4'd0;
        for (j = 0; j < 16; j = j + 1) begin
            if (mask_reg[j]) begin
                top_pos = j[3:0];
            end
        end
        rest_mask = mask_reg & ~(16'd1 << top_pos);
        low_pos = 4'd0;
        for (j = 0; j < 16; j = j + 1) begin
            if (rest_mask[j]) begin
                low_pos = j[3:0];
            end
        end
    end

    wire               has_lower = |rest_mask;
    wire signed [15:0] level     = level_reg[16*top_pos +: 16];
    wire               is_one    = (level == 16'sd1) || (level == -16'sd1);
    wire               take_one  = in_ones_reg && (ones_reg != 2'd3) && is_one;
    wire [3:0]         zeros_now = first_reg ? (top_pos + 4'd1 - total_reg[3:0]) : zeros_reg;
    wire [3:0]         left_now  = first_reg ? zeros_now : left_reg;
    wire [3:0]         run_now   = top_pos - low_pos - 4'd1;
    wire               code_run  = has_lower && (left_now != 4'd0);

    // CODE TABLES
    wire [1:0]  token_ones = (state_reg == ST_COEF && take_one) ? ones_reg + 2'd1 : ones_reg;
    wire [20:0] token_code;
    wire [12:0] zeros_code;
    wire [14:0] run_code;

    gv_bsw_token u_token (
        .token_class (class_reg),
        .token_total (total_reg),
        .token_ones  (token_ones),
        .token_code  (token_code)
    );

    gv_bsw_vlc u_vlc (
        .zeros_chroma_dc (chroma_dc_reg),
        .zeros_index     (total_reg[3:0]),
        .zeros_total     (zeros_reg),
        .zeros_code      (zeros_code),
        .run_left        (left_now),
        .run_value       (run_now),
        .run_code        (run_code)
    );

    wire [4:0]  token_len  = token_code[20:16];
    wire [15:0] token_bits = token_code[15:0];
    wire [3:0]  run_len    = run_code[14:11];
    wire [10:0] run_bits   = run_code[10:0];

    // LEVEL CODE
    wire [2:0]  suffix_now = in_ones_reg ? (((total_reg > 5'd10) && (ones_reg != 2'd3)) ? 3'd1 : 3'd0)
                                         : suffix_reg;
    wire        adjust     = in_ones_reg && (ones_reg != 2'd3);
    wire [16:0] magnitude  = level[15] ? {1'b0, -level} : {1'b0, level};
    wire [17:0] code_raw   = level[15] ? {magnitude, 1'b0} - 18'd1 : {magnitude, 1'b0} - 18'd2;
    wire [17:0] level_code = adjust ? code_raw - 18'd2 : code_raw;
    wire [17:0] escape_base = (suffix_now == 3'd0) ? 18'd30 : (18'd15 << suffix_now);
    /* verilator lint_off UNUSEDSIGNAL */
    // The bound checker reads the upper suffix bits, and the prefix is below 15 where it is used
    wire [17:0] escape_suffix = level_code - escape_base;
    wire [17:0] prefix_wide = level_code >> suffix_now;
    /* verilator lint_on UNUSEDSIGNAL */

    reg [27:0] level_bits;
    reg [4:0]  level_len;
    always @(*) begin
        if (suffix_now == 3'd0 && level_code < 18'd14) begin
            level_bits = 28'd1;
            level_len  = level_code[4:0] + 5'd1;
        end else if (suffix_now == 3'd0 && level_code < 18'd30) begin
            level_bits = {23'd0, 1'b1, level_code[3:0] - 4'd14};
            level_len  = 5'd19;
        end else if (level_code < escape_base) begin
            level_bits = (28'd1 << suffix_now) | ({10'd0, level_code} & ((28'd1 << suffix_now) - 28'd1));
            level_len  = prefix_wide[4:0] + 5'd1 + {2'd0, suffix_now};
        end else begin
            level_bits = {15'd0, 1'b1, escape_suffix[11:0]};
            level_len  = 5'd28;
        end
    end

    wire [2:0] suffix_base = (suffix_now == 3'd0) ? 3'd1 : suffix_now;
    wire [2:0] suffix_next = ((magnitude > (17'd3 << (suffix_base - 3'd1))) && (suffix_base != 3'd6))
                             ? suffix_base + 3'd1 : suffix_base;

    // TOKEN WITH SIGNS
    wire [2:0]  signs_now   = take_one ? {signs_reg[1:0], level[15]} : signs_reg;
    wire [18:0] head_bits   = {token_bits, 3'd0} >> (2'd3 - token_ones) | {16'd0, signs_now & ((3'd1 << token_ones) - 3'd1)};
    wire [4:0]  head_len    = token_len + {3'd0, token_ones};

    // TAIL OF THE BLOCK
    wire        code_zeros = (total_reg != max_coeff_reg);
    wire [3:0]  zeros_len  = code_zeros ? zeros_code[12:9] : 4'd0;
    wire [63:0] tail_bits  = ({55'd0, code_zeros ? zeros_code[8:0] : 9'd0} << run_len_reg) | {16'd0, run_acc_reg};
    wire [6:0]  tail_len   = {3'd0, zeros_len} + {1'b0, run_len_reg};

    // ELEMENT OF THIS CYCLE
    reg        emit;
    reg [63:0] emit_bits;
    reg [6:0]  emit_len;
    always @(*) begin
        emit      = 1'b0;
        emit_bits = 64'd0;
        emit_len  = 7'd0;
        case (state_reg)
            ST_LOAD: begin
                if (total_reg == 5'd0) begin
                    emit      = 1'b1;
                    emit_bits = {48'd0, token_bits};
                    emit_len  = {2'd0, token_len};
                end
            end
            ST_COEF: begin
                if (!take_one) begin
                    emit = 1'b1;
                    if (in_ones_reg) begin
                        emit_bits = ({45'd0, head_bits} << level_len) | {36'd0, level_bits};
                        emit_len  = {2'd0, head_len} + {2'd0, level_len};
                    end else begin
                        emit_bits = {36'd0, level_bits};
                        emit_len  = {2'd0, level_len};
                    end
                end else if (!has_lower) begin
                    emit      = 1'b1;
                    emit_bits = {45'd0, head_bits};
                    emit_len  = {2'd0, head_len};
                end
            end
            ST_TAIL: begin
                emit      = (tail_len != 7'd0);
                emit_bits = tail_bits;
                emit_len  = tail_len;
            end
            default: begin
                emit = 1'b0;
            end
        endcase
    end

    wire space   = !elem_valid || elem_ready;
    wire advance = !emit || space;

    assign load     = emit && space && !abort;
    assign load_len = emit_len;

    assign done = (state_reg == ST_TAIL) && advance && !abort ||
                  (state_reg == ST_LOAD) && (total_reg == 5'd0) && advance && !abort;

    // STATE
    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    state_next = ST_LOAD;
                end
            end
            ST_LOAD: begin
                if (total_reg == 5'd0) begin
                    if (advance) begin
                        state_next = ST_IDLE;
                    end
                end else begin
                    state_next = ST_COEF;
                end
            end
            ST_COEF: begin
                if (advance && !has_lower) begin
                    state_next = ST_TAIL;
                end
            end
            ST_TAIL: begin
                if (advance) begin
                    state_next = ST_IDLE;
                end
            end
            default: begin
                state_next = ST_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n || abort) begin
            state_reg  <= ST_IDLE;
            elem_valid <= 1'b0;
        end else begin
            state_reg <= state_next;
            if (emit && space) begin
                elem_valid <= 1'b1;
            end else if (elem_ready) begin
                elem_valid <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (emit && space) begin
            elem_bits <= emit_bits;
            elem_len  <= emit_len;
        end
    end

    // BLOCK STATE
    always @(posedge clk) begin
        if (state_reg == ST_IDLE && start) begin
            class_reg     <= start_class;
            chroma_dc_reg <= start_chroma_dc;
            max_coeff_reg <= start_chroma_dc ? 5'd4 : (start_ac ? 5'd15 : 5'd16);
            total_reg     <= start_total;
            first_reg     <= 1'b1;
            in_ones_reg   <= 1'b1;
            ones_reg      <= 2'd0;
            signs_reg     <= 3'd0;
            run_acc_reg   <= {RUN_W{1'b0}};
            run_len_reg   <= 6'd0;
        end
        if (state_reg == ST_LOAD) begin
            level_reg <= lvl_rd_data;
            mask_reg  <= load_mask;
        end
        if (state_reg == ST_COEF && advance) begin
            mask_reg  <= rest_mask;
            first_reg <= 1'b0;
            zeros_reg <= zeros_now;
            left_reg  <= code_run ? left_now - run_now : left_now;
            if (take_one) begin
                ones_reg  <= ones_reg + 2'd1;
                signs_reg <= signs_now;
            end else begin
                in_ones_reg <= 1'b0;
                suffix_reg  <= suffix_next;
            end
            if (code_run) begin
                run_acc_reg <= (run_acc_reg << run_len) | {{(RUN_W-11){1'b0}}, run_bits};
                run_len_reg <= run_len_reg + {2'd0, run_len};
            end
        end
    end

endmodule
