// Mode decision sequence: token capture, candidate order and block schedule
`include "gv_defs.vh"

module gv_md_seq #(
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]            busy,

    // INPUT TOKEN
    input  wire                                in_valid,
    output wire                                in_ready,
    input  wire [`GV_TOK_W-1:0]                in_tok,
    input  wire [`GV_SRC_SLOT_W-1:0]           in_src_slot,
    input  wire [`GV_FR_W-1:0]                 in_res,
    input  wire                                in_buf,
    input  wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   rc_mb_qp,

    // SOURCE AND FME PREDICTION READS
    output wire                                src_rd_en,
    output wire [`GV_SRC_SLOT_W-1:0]           src_rd_slot,
    output wire                                src_rd_chroma,
    output wire [3:0]                          src_rd_row,
    output wire                                pred_rd_en,
    output wire                                pred_rd_buf,
    output wire [1:0]                          pred_rd_cand,
    output wire                                pred_rd_chroma,
    output wire [3:0]                          pred_rd_row,
    output reg                                 pred_take_reg,      // prediction row arriving
    output reg  [4:0]                          pred_take_row,

    // MACROBLOCK
    output reg  [4:0]                          state_reg,
    output reg  [2:0]                          phase_reg,
    output reg  [5:0]                          cnt_reg,
    output reg                                 pass_reg,           // second pass of DC-coded blocks
    output reg  [`GV_TOK_W-1:0]                tok_reg,
    output reg  [`GV_D_W-1:0]                  desc_reg,
    output reg  [5:0]                          qp_reg,             // bounded rate control QP of this MB
    output wire                                pframe,
    output wire                                killed,
    output wire                                frame_start,
    output wire [5:0]                          frame_qp,
    output wire [16:0]                         lambda_mode,
    output wire [8:0]                          lambda_motion,

    // CANDIDATE
    output reg  [1:0]                          cand_mode,          // Intra 16x16 or chroma mode under test
    output reg  [1:0]                          cand_idx,           // FME candidate under test
    output reg  [351:0]                        cand_mvd,
    output reg  [4:0]                          cand_nmvd,
    output wire [319:0]                        cur_mv,
    output wire [7:0]                          cur_sub,
    output wire                                skip_go,
    output wire                                i4_start,

    // DATA PATH STATUS
    input  wire [19:0]                         skip_vector,
    input  wire                                part_valid,
    input  wire [4:0]                          part_total,
    input  wire signed [10:0]                  mvd_x,
    input  wire signed [10:0]                  mvd_y,
    input  wire                                smc_idle,
    input  wire                                smc_done,
    input  wire                                i16_idle,
    input  wire                                isrch_ready,
    input  wire                                isrch_empty,
    input  wire [3:0]                          i16_pick,
    input  wire [3:0]                          c_pick,
    input  wire                                main_issue,
    input  wire                                code_idle,
    input  wire                                code_empty,
    input  wire                                dcy_ready,
    input  wire                                dcc_ready,
    input  wire                                i4_done_mb,
    input  wire                                ev_done,
    input  wire [5:0]                          qp_pred,
    input  wire                                refit,
    input  wire                                out_free_valid
);

    `include "gv_md_states.vh"

    // The P_Skip vector is known once the neighbours are loaded. Its first row needs at least six window
    // reads, so it always arrives after the source row it is compared with.
    localparam [5:0] SKIP_START = 6'd4;
    localparam [1:0] INTER_LAST = 2'd2;  // K_INTER - 1

    // TOKEN AND CANDIDATE STATE
    reg                      sub_reg;            // second Intra 16x16 or chroma mode
    reg [1:0]                inter_step_reg;     // FME candidates already coded
    reg [`GV_SRC_SLOT_W-1:0] src_slot_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`GV_FR_W-1:0]       res_reg;            // FME's estimated predictor is replaced by the exact one
    /* verilator lint_on UNUSEDSIGNAL */
    reg                      buf_reg;
    reg [1:0]                inter_second;
    reg [1:0]                inter_third;
    reg [3:0]                cmode_mask;
    reg [3:0]                lmode_mask;
    reg                      skip_honoured;
    reg                      skip_pend_reg;      // P_Skip compensation still running

    wire [`GV_SLOT_W-1:0] slot = tok_reg[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];

    assign pframe = (INTER_ENABLE != 0) && desc_reg[`GV_D_PFRAME];
    assign killed = slot_kill[slot];

    // QP CONSTANTS
    gv_md_qp u_qp (
        .qp            (qp_reg),
        .lambda_mode   (lambda_mode),
        .lambda_motion (lambda_motion)
    );

    // FME CANDIDATES
    wire [`GV_FC_W-1:0] fc [0:3];
    genvar gc;
    generate
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_fc
            assign fc[gc] = res_reg[`GV_FR_CAND_LSB + gc*`GV_FC_W +: `GV_FC_W];
        end
    endgenerate
    assign cur_mv  = fc[cand_idx][`GV_FC_MV_LSB +: 320];
    assign cur_sub = fc[cand_idx][`GV_FC_SUB_LSB +: 8];

    // EARLY SKIP AND THE 4X4 CANDIDATE
    // The 4x4 candidate runs beside the others from the start of the decision
    wire eskip_now = pframe && res_reg[`GV_FR_ESKIP] && (skip_vector == res_reg[`GV_FR_SKIPMV_LSB +: 20]);

    assign i4_start = (state_reg == S_PREP) && i16_idle && !eskip_now;
    assign skip_go  = (state_reg == S_LOAD) && (cnt_reg == SKIP_START) && pframe;

    // SOURCE AND PREDICTION READS
    assign src_rd_en      = (state_reg == S_LOAD) && (cnt_reg < 6'd24);
    assign src_rd_slot    = src_slot_reg;
    assign src_rd_chroma  = cnt_reg[4];
    assign src_rd_row     = cnt_reg[3:0];

    // The first FME candidate is read beside the source, and its chroma rows again once the intra chroma
    // modes have sent their last block. Each later one is read once the one before has sent its last block.
    reg        next_active_reg;
    reg        next_done_reg;
    reg  [4:0] next_row_reg;
    reg  [1:0] next_cand_reg;
    wire       pred_load = pframe && (state_reg == S_LOAD) && (cnt_reg != 6'd0) && (cnt_reg <= 6'd24);
    wire [4:0] pred_row  = pred_load ? cnt_reg[4:0] - 5'd1 : next_row_reg;

    assign pred_rd_en     = (INTER_ENABLE != 0) && (pred_load || next_active_reg);
    assign pred_rd_buf    = buf_reg;
    assign pred_rd_cand   = pred_load ? cand_idx : next_cand_reg;
    assign pred_rd_chroma = pred_row[4];
    assign pred_rd_row    = pred_row[3:0];

    // Three lowest costs of four, ties to the lower index
    function [3:0] three_best;
        input [3:0]  ok;
        input [75:0] cost;
        integer m;
        integer n;
        integer rank;
        begin
            three_best = 4'd0;
            for (m = 0; m < 4; m = m + 1) begin
                rank = 0;
                for (n = 0; n < 4; n = n + 1) begin
                    if (ok[n] && (cost[19*n +: 19] < cost[19*m +: 19] ||
                                  (cost[19*n +: 19] == cost[19*m +: 19] && n < m))) begin
                        rank = rank + 1;
                    end
                end
                if (ok[m] && rank < 3) begin
                    three_best[m] = 1'b1;
                end
            end
        end
    endfunction

    function [1:0] lowest_set;
        input [2:0] mask;
        begin
            lowest_set = mask[0] ? 2'd0 : mask[1] ? 2'd1 : mask[2] ? 2'd2 : 2'd3;
        end
    endfunction

    // Shortlist of FME candidates by cost, ties to the lower index
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3:0] inter_mask = three_best(4'hF, {fc[3][`GV_FC_COST_LSB +: 18], 1'b0, fc[2][`GV_FC_COST_LSB +: 18], 1'b0,
                                              fc[1][`GV_FC_COST_LSB +: 18], 1'b0, fc[0][`GV_FC_COST_LSB +: 18], 1'b0});
    /* verilator lint_on UNUSEDSIGNAL */

    // The shortlist leaves out exactly one of the four, so each place is a single mux in FME order
    wire [1:0] inter_first_idx  = inter_mask[0] ? 2'd0 : 2'd1;
    wire [1:0] inter_second_idx = (inter_mask[0] && inter_mask[1]) ? 2'd1 : 2'd2;
    wire [1:0] inter_third_idx  = inter_mask[3] ? 2'd3 : 2'd2;

    // ACCEPTANCE
    wire accept = (state_reg == S_IDLE) && smc_idle && in_valid;
    assign in_ready = (state_reg == S_IDLE) && smc_idle;

    assign frame_start = accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]] && in_tok[`GV_TOK_FRM_FIRST];

    // MACROBLOCK QP
    // A re-decided MB opens a slice whose QP is the frame QP, so its QP is bounded again around that
    wire [`GV_D_W-1:0] in_desc    = desc_flat[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_D_W +: `GV_D_W];
    wire               refit_take = (state_reg == S_FINAL) && refit;
    reg  [5:0]         qp_req_reg;
    wire [5:0]         qp_bounded;

    gv_md_qpbound u_qpbound (
        .qp_req  (refit_take ? qp_req_reg : rc_mb_qp[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_QP_W +: `GV_QP_W]),
        .qp_pred (refit_take ? desc_reg[`GV_D_QP_LSB +: 6] : frame_start ? in_desc[`GV_D_QP_LSB +: 6] : qp_pred),
        .dqp_max (refit_take ? desc_reg[`GV_D_DQP_MAX_LSB +: 3] : in_desc[`GV_D_DQP_MAX_LSB +: 3]),
        .qp      (qp_bounded)
    );

    assign frame_qp = in_desc[`GV_D_QP_LSB +: 6];

    // MAIN SEQUENCE
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= S_IDLE;
            phase_reg       <= PH_SKIP;
            cnt_reg         <= 6'd0;
            sub_reg         <= 1'b0;
            inter_step_reg  <= 2'd0;
            skip_pend_reg   <= 1'b0;
        end else begin
            // P_Skip compensation
            if (skip_go) begin
                skip_pend_reg <= 1'b1;
            end
            if (smc_done) begin
                skip_pend_reg <= 1'b0;
            end

            if (state_reg != S_IDLE && state_reg != S_ABORT && killed) begin
                state_reg <= S_ABORT;
            end else begin
                case (state_reg)
                    S_IDLE: begin
                        skip_pend_reg <= 1'b0;
                        if (accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]) begin
                            state_reg <= S_LOAD;
                            cnt_reg   <= 6'd0;
                        end
                    end

                    S_LOAD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd0) begin
                            cand_idx <= inter_first_idx;
                        end
                        if (cnt_reg == 6'd24) begin
                            state_reg <= S_PREP;
                        end
                    end

                    S_PREP: if (i16_idle) begin
                        cnt_reg       <= 6'd0;
                        skip_honoured <= eskip_now;
                        if (pframe) begin
                            // P_Skip is the first candidate. The chroma modes and the first FME candidate are
                            // coded while its compensation runs.
                            sub_reg        <= 1'b0;
                            inter_step_reg <= 2'd0;
                            if (eskip_now) begin
                                phase_reg <= PH_INTER;
                                state_reg <= S_MVD;
                            end else begin
                                phase_reg <= PH_CHROMA;
                                state_reg <= S_CSATD;
                            end
                        end else begin
                            phase_reg <= PH_CHROMA;
                            state_reg <= S_CSATD;
                        end
                    end

                    S_SKIP: begin
                        if (!skip_pend_reg) begin
                            state_reg <= S_EVAL;
                        end
                    end

                    S_PRED_RD: begin
                        if (next_done_reg) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_MVD;
                        end
                    end

                    S_MVD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (part_valid) begin
                            cand_mvd[22*cnt_reg[3:0] +: 22] <= {mvd_y, mvd_x};
                        end
                        if (cnt_reg + 6'd1 >= {1'b0, part_total}) begin
                            cand_nmvd <= part_total;
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b0;
                            state_reg <= S_LBLK;
                        end
                    end

                    S_LDC: begin
                        if (dcy_ready) begin
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b1;
                            state_reg <= S_LBLK;
                        end
                    end

                    S_LBLK: begin
                        if (main_issue) begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd15) begin
                                cnt_reg <= 6'd0;
                                if (phase_reg == PH_INTER) begin
                                    state_reg <= S_CBLK;
                                end else if (!pass_reg) begin
                                    state_reg <= S_LDC;
                                end else begin
                                    state_reg <= S_DRAIN;
                                end
                            end
                        end
                    end

                    S_CDC: begin
                        if (dcc_ready) begin
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b1;
                            state_reg <= S_CBLK;
                        end
                    end

                    S_CBLK: begin
                        if (main_issue) begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd7) begin
                                cnt_reg   <= 6'd0;
                                state_reg <= pass_reg ? S_DRAIN : S_CDC;
                            end
                        end
                    end

                    S_DRAIN: begin
                        if (code_idle) begin
                            state_reg <= (phase_reg == PH_CHROMA) ? S_CEVAL : S_MBRATE;
                        end
                    end

                    S_EVAL: begin
                        cnt_reg <= 6'd0;

                        // Next candidate
                        if (phase_reg == PH_INTER && inter_step_reg != INTER_LAST) begin
                            inter_step_reg <= inter_step_reg + 2'd1;
                            cand_idx       <= (inter_step_reg == 2'd0) ? inter_second : inter_third;
                            state_reg      <= S_PRED_RD;
                        end else if (phase_reg == PH_INTER) begin
                            if (skip_honoured) begin
                                state_reg <= S_FINAL;
                            end else begin
                                phase_reg <= PH_I16;
                                state_reg <= S_LSATD;
                                sub_reg   <= 1'b0;
                            end
                        end else if (phase_reg == PH_I16 && !sub_reg && lmode_mask != 4'd0) begin
                            sub_reg   <= 1'b1;
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg   <= 6'd2;
                            state_reg <= S_LSET;
                        end else if (phase_reg == PH_I16) begin
                            phase_reg <= PH_I4;
                            state_reg <= S_I4WAIT;
                        end else begin
                            state_reg <= S_FINAL;
                        end
                    end

                    S_CSATD: begin
                        if (isrch_ready) begin
                            cmode_mask <= c_pick;
                            state_reg  <= S_CSET;
                            sub_reg    <= 1'b0;
                            cnt_reg    <= 6'd1;
                        end
                    end

                    S_CSET: begin
                        if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(cmode_mask[2:0]);
                            cmode_mask[lowest_set(cmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd11) begin
                                cnt_reg   <= 6'd0;
                                pass_reg  <= 1'b0;
                                state_reg <= S_CBLK;
                            end
                        end
                    end

                    S_CEVAL: begin
                        if (!sub_reg && cmode_mask != 4'd0) begin
                            sub_reg <= 1'b1;
                            cnt_reg <= 6'd1;
                            state_reg <= S_CSET;
                        end else if (pframe) begin
                            phase_reg      <= PH_INTER;
                            state_reg      <= S_PRED_RD;
                            cnt_reg        <= 6'd0;
                            sub_reg        <= 1'b0;
                            inter_step_reg <= 2'd0;
                        end else begin
                            phase_reg <= PH_I16;
                            state_reg <= S_LSATD;
                            cnt_reg   <= 6'd0;
                            sub_reg   <= 1'b0;
                        end
                    end

                    S_LSATD: begin
                        lmode_mask <= i16_pick;
                        cnt_reg    <= 6'd1;
                        state_reg  <= S_LSET;
                    end

                    S_LSET: begin
                        if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd19) begin
                                cnt_reg   <= 6'd0;
                                pass_reg  <= 1'b0;
                                state_reg <= S_LBLK;
                            end
                        end
                    end

                    S_I4WAIT: begin
                        if (i4_done_mb) begin
                            state_reg <= S_MBRATE;
                        end
                    end

                    S_MBRATE: begin
                        if (ev_done) begin
                            state_reg <= skip_pend_reg ? S_SKIP : S_EVAL;
                        end
                    end

                    S_FINAL: begin
                        if (refit) begin
                            // Close the slice before this MB and decide it again as the first of a new one
                            cnt_reg         <= 6'd0;
                            state_reg       <= S_LOAD;
                        end else begin
                            state_reg <= S_WAIT_OUT;
                        end
                    end

                    S_WAIT_OUT: begin
                        if (out_free_valid) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_COPY;
                        end
                    end

                    S_COPY: begin
                        cnt_reg    <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd27) begin
                            state_reg <= S_DONE;
                        end
                    end

                    S_DONE: begin
                        state_reg      <= S_IDLE;
                    end

                    default: begin
                        // S_ABORT waits for outstanding window reads, and drops every block and search of the
                        // abandoned macroblock as it returns, so none of them can reach the next one
                        if (smc_idle && code_empty && isrch_empty) begin
                            state_reg <= S_IDLE;
                        end
                    end
                endcase
            end
        end
    end

    // FME PREDICTION AFTER THE LOAD
    wire last_issue   = (state_reg == S_CBLK) && pass_reg && main_issue && (cnt_reg == 6'd7) && !killed;
    wire next_chroma  = last_issue && pframe && (phase_reg == PH_CHROMA) && (sub_reg || cmode_mask == 4'd0);
    wire next_start   = next_chroma || (last_issue && (phase_reg == PH_INTER) && inter_step_reg != INTER_LAST);

    always @(posedge clk) begin
        if (!rst_n) begin
            next_active_reg <= 1'b0;
            next_done_reg   <= 1'b0;
            next_row_reg    <= 5'd0;
            next_cand_reg   <= 2'd0;
            pred_take_reg   <= 1'b0;
        end else begin
            pred_take_reg <= pred_rd_en;
            if (next_start) begin
                next_active_reg <= 1'b1;
                next_done_reg   <= 1'b0;
                next_row_reg    <= next_chroma ? 5'd16 : 5'd0;
                next_cand_reg   <= next_chroma ? cand_idx : (inter_step_reg == 2'd0) ? inter_second : inter_third;
            end else if (state_reg == S_ABORT) begin
                next_active_reg <= 1'b0;
            end else if (next_active_reg) begin
                next_row_reg <= next_row_reg + 5'd1;
                if (next_row_reg == 5'd23) begin
                    next_active_reg <= 1'b0;
                    next_done_reg   <= 1'b1;
                end
            end
        end
        pred_take_row <= pred_row;
    end

    // TOKEN CAPTURE AND DATA PATH REGISTERS
    always @(posedge clk) begin
        if (accept) begin
            tok_reg      <= in_tok;
            src_slot_reg <= in_src_slot;
            res_reg      <= in_res;
            buf_reg      <= in_buf;
            desc_reg     <= in_desc;
            qp_req_reg   <= rc_mb_qp[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_QP_W +: `GV_QP_W];
        end
        if (accept || refit_take) begin
            qp_reg <= qp_bounded;
        end

        // Shortlist of FME candidates
        if (state_reg == S_LOAD && cnt_reg == 6'd0) begin
            inter_second <= inter_second_idx;
            inter_third  <= inter_third_idx;
        end
    end

    // BUSY
    reg [`GV_NUM_SLOTS-1:0] own_busy;
    always @* begin
        own_busy = {`GV_NUM_SLOTS{1'b0}};
        if (state_reg != S_IDLE) begin
            own_busy[slot] = 1'b1;
        end
    end
    assign busy = own_busy;

endmodule
