// Ping-pong prediction buffers of FME with their ownership, luma and chroma in 32-bit column groups
`include "gv_defs.vh"

module gv_fme_buf (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [`GV_NUM_SLOTS-1:0] slot_kill,
    input  wire              hand_out,          // buffer wr_buf goes to MD
    input  wire [`GV_SLOT_W-1:0] hand_out_slot,
    input  wire              release_oldest,
    output reg  [1:0]        busy,
    output reg  [`GV_SLOT_W-1:0] slot0,
    output reg  [`GV_SLOT_W-1:0] slot1,
    input  wire              wr_buf,
    input  wire              luma_wr_en,
    input  wire [3:0]        luma_wr_groups,    // 4-byte column groups written
    input  wire [1:0]        luma_wr_cand,
    input  wire [3:0]        luma_wr_row,
    input  wire [127:0]      luma_wr_data,
    input  wire              chroma_wr_en,
    input  wire [3:0]        chroma_wr_groups,
    input  wire [1:0]        chroma_wr_cand,
    input  wire [2:0]        chroma_wr_row,
    input  wire [127:0]      chroma_wr_data,
    input  wire              rd_en,
    input  wire              rd_buf,
    input  wire [1:0]        rd_cand,
    input  wire              rd_chroma,
    input  wire [3:0]        rd_row,
    output wire [127:0]      rd_data
);

    // OWNERSHIP
    // A buffer is busy from its hand-out until MD releases it or its slot is killed.
    reg older_reg;                  // the buffer handed out first while both are busy
    reg release_buf;

    always @(*) begin
        release_buf = (busy == 2'b11) ? older_reg : busy[1];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy      <= 2'b00;
            older_reg <= 1'b0;
        end else begin
            if (release_oldest) begin
                busy[release_buf] <= 1'b0;
            end
            if (busy[0] && slot_kill[slot0]) begin
                busy[0] <= 1'b0;
            end
            if (busy[1] && slot_kill[slot1]) begin
                busy[1] <= 1'b0;
            end
            if (hand_out) begin
                busy[wr_buf] <= 1'b1;
                older_reg    <= busy[!wr_buf] ? !wr_buf : wr_buf;
            end
        end
    end

    always @(posedge clk) begin
        if (hand_out && !wr_buf) begin
            slot0 <= hand_out_slot;
        end
        if (hand_out && wr_buf) begin
            slot1 <= hand_out_slot;
        end
    end

    // STORAGE
    wire [127:0] luma_data;
    wire [127:0] chroma_data;
    reg          chroma_sel_reg;

    always @(posedge clk) begin
        if (rd_en) begin
            chroma_sel_reg <= rd_chroma;
        end
    end

    assign rd_data = chroma_sel_reg ? chroma_data : luma_data;

    genvar g;

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_group
            gv_ram_1r1w #(
                .WIDTH (32),
                .DEPTH (128)
            ) u_luma (
                .clk     (clk),
                .wr_en   (luma_wr_en && luma_wr_groups[g]),
                .wr_addr ({wr_buf, luma_wr_cand, luma_wr_row}),
                .wr_data (luma_wr_data[g*32 +: 32]),
                .rd_en   (rd_en && !rd_chroma),
                .rd_addr ({rd_buf, rd_cand, rd_row}),
                .rd_data (luma_data[g*32 +: 32])
            );

            gv_ram_1r1w #(
                .WIDTH (32),
                .DEPTH (64)
            ) u_chroma (
                .clk     (clk),
                .wr_en   (chroma_wr_en && chroma_wr_groups[g]),
                .wr_addr ({wr_buf, chroma_wr_cand, chroma_wr_row}),
                .wr_data (chroma_wr_data[g*32 +: 32]),
                .rd_en   (rd_en && rd_chroma),
                .rd_addr ({rd_buf, rd_cand, rd_row[2:0]}),
                .rd_data (chroma_data[g*32 +: 32])
            );
        end
    endgenerate

    // The chroma rows are 0..7, so the top row bit is not used there
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_row_bit;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_row_bit = rd_row[3];

endmodule
