// Commit checks bound into every gv_ctrl_cfg
`include "gv_defs.vh"

module gv_ctrl_cfg_chk #(
    parameter CFG_W = 290
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 commit_pend_reg,
    input wire                 cfg_wr,
    input wire                 disp_take,
    input wire                 do_commit,
    input wire [3:0]           chk_result_reg,
    input wire [7:0]           gen_reg,
    input wire [CFG_W-1:0]     shadow_reg,
    input wire [`GV_MBN_W-1:0] sh_nmb_reg,
    input wire [`GV_D_W-1:0]   desc_next,
    input wire [127:0]         rc_cfg
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    // Shadow locked while a commit is pending
    a_shadow_lock: assert property (commit_pend_reg |-> !cfg_wr);

    // COMMITTED SHADOW PER GENERATION
    localparam C_WIDTH  = 0;
    localparam C_HEIGHT = 11;
    localparam C_LEVEL  = 22;
    localparam C_CQP    = 30;
    localparam C_IDC    = 35;
    localparam C_ALPHA  = 37;
    localparam C_BETA   = 41;
    localparam C_CBR    = 45;
    localparam C_MBRC   = 46;
    localparam C_QP     = 47;
    localparam C_QP_MIN = 53;
    localparam C_QP_MAX = 59;
    localparam C_IOFS   = 65;
    localparam C_DQP    = 71;
    localparam C_TARGET = 74;
    localparam C_BUCKET = 98;
    localparam C_FULL   = 130;
    localparam C_SLICE  = 162;
    localparam C_EPRES  = 178;
    localparam C_SKIP   = 186;

    logic [CFG_W-1:0]     snap     [0:255];
    logic [`GV_MBN_W-1:0] snap_nmb [0:255];
    logic [255:0]         snap_ok;

    always @(posedge clk) begin
        if (!rst_n) begin
            snap_ok <= '0;
        end else if (do_commit) begin
            snap[gen_reg + 8'd1]     <= shadow_reg;
            snap_nmb[gen_reg + 8'd1] <= sh_nmb_reg;
            snap_ok[gen_reg + 8'd1]  <= (chk_result_reg == 4'd0);
        end
    end

    wire [7:0]           job_gen = desc_next[`GV_D_GEN_LSB +: 8];
    wire [CFG_W-1:0]     cfg     = snap[job_gen];
    wire [10:0]          width   = cfg[C_WIDTH +: 11];
    wire [10:0]          height  = cfg[C_HEIGHT +: 11];
    wire [`GV_MBX_W-1:0] wmb     = width[10:4] + {6'd0, |width[3:0]};
    wire [`GV_MBY_W-1:0] hmb     = height[10:4] + {6'd0, |height[3:0]};

    wire desc_match =
        (desc_next[`GV_D_WIDTH_LSB +: 11] == width) &&
        (desc_next[`GV_D_HEIGHT_LSB +: 11] == height) &&
        (desc_next[`GV_D_WMB_LSB +: `GV_MBX_W] == wmb) &&
        (desc_next[`GV_D_HMB_LSB +: `GV_MBY_W] == hmb) &&
        (desc_next[`GV_D_NMB_LSB +: `GV_MBN_W] == snap_nmb[job_gen]) &&
        (desc_next[`GV_D_LEVEL_LSB +: 8] == cfg[C_LEVEL +: 8]) &&
        (desc_next[`GV_D_SLICE_MAX_LSB +: 16] == cfg[C_SLICE +: 16]) &&
        (desc_next[`GV_D_EP_RES_LSB +: 8] == cfg[C_EPRES +: 8]) &&
        (desc_next[`GV_D_SKIP_THR_LSB +: 16] == cfg[C_SKIP +: 16]) &&
        (desc_next[`GV_D_DBF_IDC_LSB +: 2] == cfg[C_IDC +: 2]) &&
        (desc_next[`GV_D_DBF_ALPHA_LSB +: 4] == cfg[C_ALPHA +: 4]) &&
        (desc_next[`GV_D_DBF_BETA_LSB +: 4] == cfg[C_BETA +: 4]) &&
        (desc_next[`GV_D_CQP_OFS_LSB +: 5] == cfg[C_CQP +: 5]) &&
        (desc_next[`GV_D_MB_RC] == (cfg[C_MBRC] && cfg[C_CBR])) &&
        (desc_next[`GV_D_QP_MIN_LSB +: 6] == cfg[C_QP_MIN +: 6]) &&
        (desc_next[`GV_D_QP_MAX_LSB +: 6] == cfg[C_QP_MAX +: 6]) &&
        (desc_next[`GV_D_DQP_MAX_LSB +: 3] == cfg[C_DQP +: 3]);

    wire rc_match = (rc_cfg == {8'd0, cfg[C_FULL +: 32], cfg[C_BUCKET +: 32], cfg[C_TARGET +: 24], 3'd0,
                                cfg[C_DQP +: 3], cfg[C_MBRC], cfg[C_CBR], cfg[C_IOFS +: 6],
                                cfg[C_QP_MAX +: 6], cfg[C_QP_MIN +: 6], cfg[C_QP +: 6]});

    // A frame is dispatched with exactly the shadow its generation committed
    a_commit_atomic: assert property (disp_take |-> snap_ok[job_gen] && desc_match && rc_match);

endmodule

bind gv_ctrl_cfg gv_ctrl_cfg_chk u_gv_ctrl_cfg_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .commit_pend_reg (commit_pend_reg),
    .cfg_wr          (cfg_wr),
    .disp_take       (disp_take),
    .do_commit       (do_commit),
    .chk_result_reg  (chk_result_reg),
    .gen_reg         (gen_reg),
    .shadow_reg      (shadow_reg),
    .sh_nmb_reg      (sh_nmb_reg),
    .desc_next       (desc_next),
    .rc_cfg          (rc_cfg)
);
