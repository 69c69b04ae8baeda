// Two output buffers of mode decision, each freed once the writer and deblocking have released it
`include "gv_defs.vh"

module gv_md_out (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    output reg  [`GV_NUM_SLOTS-1:0]  busy,

    // FILL SIDE
    output wire                      free_valid,
    input  wire                      lvl_wr_en,
    input  wire [`GV_BLK_W-1:0]      lvl_wr_blk,
    input  wire [255:0]              lvl_wr_data,
    input  wire                      rec_wr_en,
    input  wire [4:0]                rec_wr_row,     // luma 0..15, chroma 16..23
    input  wire [127:0]              rec_wr_data,
    input  wire                      commit,
    input  wire [`GV_TOK_W-1:0]      commit_tok,
    input  wire [`GV_R_W-1:0]        commit_hdr,
    input  wire [`GV_F_W-1:0]        commit_par,

    // BITSTREAM WRITER
    output wire                      bsw_valid,
    input  wire                      bsw_ready,
    output wire [`GV_TOK_W-1:0]      bsw_tok,
    output wire                      bsw_buf,
    output wire [`GV_R_W-1:0]        bsw_hdr,
    input  wire                      lvl_rd_en,
    input  wire                      lvl_rd_buf,
    input  wire [`GV_BLK_W-1:0]      lvl_rd_blk,
    output wire [255:0]              lvl_rd_data,
    input  wire                      bsw_release,

    // DEBLOCKING
    output wire                      dbf_valid,
    input  wire                      dbf_ready,
    output wire [`GV_TOK_W-1:0]      dbf_tok,
    output wire                      dbf_buf,
    output wire [`GV_F_W-1:0]        dbf_par,
    input  wire                      rec_rd_en,
    input  wire                      rec_rd_buf,
    input  wire                      rec_rd_chroma,
    input  wire [3:0]                rec_rd_row,
    output wire [127:0]              rec_rd_data,
    input  wire                      dbf_release
);

    // BUFFER STATE
    reg [1:0]              full_reg;
    reg [1:0]              bsw_sent_reg;
    reg [1:0]              bsw_rel_reg;
    reg [1:0]              dbf_sent_reg;
    reg [1:0]              dbf_rel_reg;
    reg                    older_reg;
    reg [`GV_TOK_W-1:0]    tok_reg [0:1];
    reg [`GV_R_W-1:0]      hdr_reg [0:1];
    reg [`GV_F_W-1:0]      par_reg [0:1];

    wire [1:0] killed;
    assign killed[0] = full_reg[0] && slot_kill[tok_reg[0][`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];
    assign killed[1] = full_reg[1] && slot_kill[tok_reg[1][`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];

    // Fill buffer, held from the first write to the commit
    reg  fill_buf_reg;
    reg  filling_reg;
    wire fill_write = lvl_wr_en || rec_wr_en;
    wire fill_buf   = filling_reg ? fill_buf_reg : full_reg[0];

    assign free_valid = !full_reg[0] || !full_reg[1];

    // Oldest qualifying buffer
    function pick;
        input [1:0] qualify;
        input       older;
        begin
            if (qualify == 2'b11) begin
                pick = older;
            end else begin
                pick = qualify[1];
            end
        end
    endfunction

    wire [1:0] bsw_q = full_reg & ~bsw_sent_reg & ~killed;
    wire [1:0] dbf_q = full_reg & ~dbf_sent_reg & ~killed;
    wire [1:0] bsw_h = full_reg & bsw_sent_reg & ~bsw_rel_reg;
    wire [1:0] dbf_h = full_reg & dbf_sent_reg & ~dbf_rel_reg;
    wire bsw_sel = pick(bsw_q, older_reg);
    wire dbf_sel = pick(dbf_q, older_reg);
    wire bsw_rsel = pick(bsw_h, older_reg);
    wire dbf_rsel = pick(dbf_h, older_reg);

    assign bsw_valid = |bsw_q;
    assign bsw_buf   = bsw_sel;
    assign bsw_tok   = tok_reg[bsw_sel];
    assign bsw_hdr   = hdr_reg[bsw_sel];
    assign dbf_valid = |dbf_q;
    assign dbf_buf   = dbf_sel;
    assign dbf_tok   = tok_reg[dbf_sel];
    assign dbf_par   = par_reg[dbf_sel];

    integer b;

    // A release during the copy must not move the rest of the copy to the buffer just freed
    always @(posedge clk) begin
        if (!rst_n) begin
            filling_reg  <= 1'b0;
            fill_buf_reg <= 1'b0;
        end else begin
            fill_buf_reg <= fill_buf;
            if (commit) begin
                filling_reg <= 1'b0;
            end else if (fill_write) begin
                filling_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            full_reg     <= 2'b00;
            bsw_sent_reg <= 2'b00;
            bsw_rel_reg  <= 2'b00;
            dbf_sent_reg <= 2'b00;
            dbf_rel_reg  <= 2'b00;
            older_reg    <= 1'b0;
        end else begin
            if (bsw_valid && bsw_ready) begin
                bsw_sent_reg[bsw_sel] <= 1'b1;
            end
            if (dbf_valid && dbf_ready) begin
                dbf_sent_reg[dbf_sel] <= 1'b1;
            end
            if (bsw_release && (|bsw_h)) begin
                bsw_rel_reg[bsw_rsel] <= 1'b1;
            end
            if (dbf_release && (|dbf_h)) begin
                dbf_rel_reg[dbf_rsel] <= 1'b1;
            end

            // FREE
            for (b = 0; b < 2; b = b + 1) begin
                if (killed[b] || (full_reg[b] && bsw_rel_reg[b] && dbf_rel_reg[b])) begin
                    full_reg[b] <= 1'b0;
                end
            end

            // FILL
            if (commit) begin
                full_reg[fill_buf]     <= 1'b1;
                bsw_sent_reg[fill_buf] <= 1'b0;
                bsw_rel_reg[fill_buf]  <= 1'b0;
                dbf_sent_reg[fill_buf] <= 1'b0;
                dbf_rel_reg[fill_buf]  <= 1'b0;
                older_reg              <= full_reg[!fill_buf] ? !fill_buf : fill_buf;
            end
        end
    end

    always @(posedge clk) begin
        if (commit) begin
            tok_reg[fill_buf] <= commit_tok;
            hdr_reg[fill_buf] <= commit_hdr;
            par_reg[fill_buf] <= commit_par;
        end
    end

    always @* begin
        busy = {`GV_NUM_SLOTS{1'b0}};
        for (b = 0; b < 2; b = b + 1) begin
            if (full_reg[b]) begin
                busy[tok_reg[b][`GV_TOK_SLOT_LSB +: `GV_SLOT_W]] = 1'b1;
            end
        end
    end

    // LEVEL AND RECONSTRUCTION RAMS
    gv_ram_1r1w #(
        .WIDTH (256),
        .DEPTH (64)
    ) u_lvl_ram (
        .clk     (clk),
        .wr_en   (lvl_wr_en),
        .wr_addr ({fill_buf, lvl_wr_blk}),
        .wr_data (lvl_wr_data),
        .rd_en   (lvl_rd_en),
        .rd_addr ({lvl_rd_buf, lvl_rd_blk}),
        .rd_data (lvl_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (64)
    ) u_rec_ram (
        .clk     (clk),
        .wr_en   (rec_wr_en),
        .wr_addr ({fill_buf, rec_wr_row}),
        .wr_data (rec_wr_data),
        .rd_en   (rec_rd_en),
        .rd_addr ({rec_rd_buf, rec_rd_chroma, rec_rd_row}),
        .rd_data (rec_rd_data)
    );

endmodule
