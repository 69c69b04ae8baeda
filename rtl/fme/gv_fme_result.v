// FME result: per-block vectors and costs of the four candidates, and the fields passed on from IME
`include "gv_defs.vh"

module gv_fme_result (
    input  wire [`GV_NUM_PART*2*`GV_MV_W-1:0] final_mv,    // y then x of every partition
    input  wire [4*18-1:0]                    cand_cost,
    input  wire [`GV_IR_W-1:0]                ime_result,
    output reg  [`GV_FR_W-1:0]                result
);

    localparam MV_W   = `GV_MV_W;
    localparam COST_W = 18;

    // Only the sub-types, predictor, early-skip flag and skip vector are passed on
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_IR_W-1:0] ime_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    wire [7:0] sub_type;
    reg  [5:0] block_part;
    reg  [1:0] block_sub;
    reg  [1:0] block8;

    integer b;
    integer c;

    assign ime_unused = ime_result;
    assign sub_type   = ime_result[`GV_IR_SUB_LSB +: 8];

    always @(*) begin
        result = {`GV_FR_W{1'b0}};
        for (c = 0; c < 4; c = c + 1) begin
            for (b = 0; b < 16; b = b + 1) begin
                block8    = {b[3], b[1]};
                block_sub = sub_type[2*block8 +: 2];
                case (c)
                    0: block_part = 6'd0;
                    1: block_part = 6'd1 + {5'd0, b[3]};
                    2: block_part = 6'd3 + {5'd0, b[1]};
                    default: begin
                        case (block_sub)
                            2'd0: block_part = 6'd5 + {4'd0, block8};
                            2'd1: block_part = 6'd9 + {3'd0, block8, 1'b0} + {5'd0, b[2]};
                            2'd2: block_part = 6'd17 + {3'd0, block8, 1'b0} + {5'd0, b[0]};
                            default: block_part = 6'd25 + {2'd0, block8, 2'b00} + {4'd0, b[2], b[0]};
                        endcase
                    end
                endcase
                result[`GV_FR_CAND_LSB + c*`GV_FC_W + `GV_FC_MV_LSB + b*2*MV_W +: 2*MV_W] =
                    final_mv[block_part*2*MV_W +: 2*MV_W];
            end
            result[`GV_FR_CAND_LSB + c*`GV_FC_W + `GV_FC_COST_LSB +: COST_W] = cand_cost[c*COST_W +: COST_W];
        end
        result[`GV_FR_CAND_LSB + 3*`GV_FC_W + `GV_FC_SUB_LSB +: 8] = sub_type;
        result[`GV_FR_PRED_LSB +: 2*MV_W]   = ime_result[`GV_IR_PRED_LSB +: 2*MV_W];
        result[`GV_FR_ESKIP]                = ime_result[`GV_IR_ESKIP];
        result[`GV_FR_SKIPMV_LSB +: 2*MV_W] = ime_result[`GV_IR_SKIPMV_LSB +: 2*MV_W];
    end

endmodule
