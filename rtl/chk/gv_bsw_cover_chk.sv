// Cover points of the macroblock records that the bitstream writer takes
`include "gv_defs.vh"

module gv_bsw_cover_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat,
    input wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    input wire                      in_valid,
    input wire                      in_ready,
    input wire [`GV_TOK_W-1:0]      in_tok,
    input wire [`GV_R_W-1:0]        in_hdr,
    input wire                      resid_escape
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

    wire [`GV_SLOT_W-1:0] slot = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire take   = in_valid && in_ready && !slot_kill[slot];
    wire pframe = desc_flat[slot * `GV_D_W + `GV_D_PFRAME];

    wire        pcm       = in_hdr[`GV_R_PCM];
    wire        i16       = in_hdr[`GV_R_INTRA] && in_hdr[`GV_R_I16] && !pcm;
    wire        luma_ac   = in_hdr[`GV_R_CBP_LSB +: 4] != 4'd0;
    wire [13:0] end_run   = in_hdr[`GV_R_END_RUN_LSB +: 14];
    wire        row_first = in_tok[`GV_TOK_ROW_FIRST];
    wire        frm_last  = in_tok[`GV_TOK_FRM_LAST];

    // The writer closes a slice when the first record of the next one arrives, and that record
    // carries the closing skip run of the slice before it.
    wire        next_slice = in_hdr[`GV_R_SLICE_START] && !in_tok[`GV_TOK_FRM_FIRST];

    // nC RANGES OF THE LUMA AC BLOCKS
    // One flag per coeff_token table, over the 16 blocks of the record
    reg         [3:0] nc_range;
    reg signed  [5:0] nc;
    integer           block;

    always @(*) begin
        nc_range = 4'd0;
        for (block = 0; block < 16; block = block + 1) begin
            nc = $signed(in_hdr[`GV_R_NC_LSB + 6 * block +: 6]);
            if (nc < 6'sd2) nc_range[0] = 1'b1;
            else if (nc < 6'sd4) nc_range[1] = 1'b1;
            else if (nc < 6'sd8) nc_range[2] = 1'b1;
            else nc_range[3] = 1'b1;
        end
    end

    // MACROBLOCK TYPES
    c_pcm_in_i:         cover property (take && pcm && !pframe);
    c_pcm_in_p:         cover property (take && pcm && pframe);

    // SLICE ENDS
    c_slice_end_mid_row:  cover property (take && next_slice && !row_first);
    c_slice_end_row_end:  cover property (take && next_slice && row_first);
    c_skip_run_closes:    cover property (take && next_slice && end_run != 14'd0);
    c_skip_run_frame_end: cover property (take && frm_last && in_hdr[`GV_R_SLICE_END] && end_run != 14'd0);

    // INTRA 16x16 AC nC
    c_i16_ac_nc_0:      cover property (take && i16 && luma_ac && nc_range[0]);
    c_i16_ac_nc_2:      cover property (take && i16 && luma_ac && nc_range[1]);
    c_i16_ac_nc_4:      cover property (take && i16 && luma_ac && nc_range[2]);
    c_i16_ac_nc_8:      cover property (take && i16 && luma_ac && nc_range[3]);

    // LEVELS
    c_level_escape:     cover property (resid_escape);

endmodule

bind gv_bsw gv_bsw_cover_chk u_gv_bsw_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .desc_flat    (desc_flat),
    .slot_kill    (slot_kill),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_tok       (in_tok),
    .in_hdr       (in_hdr),
    .resid_escape ((u_resid.state_reg == 2'd2) && !u_resid.take_one && (u_resid.level_len == 5'd28))
);
