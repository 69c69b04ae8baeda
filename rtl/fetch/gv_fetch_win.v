// Reference search-window banks with the IME, FME and MD read ports
`include "gv_defs.vh"

module gv_fetch_win (
    input  wire         clk,
    input  wire         rst_n,

    // fill
    input  wire         wr_en,
    input  wire [3:0]   wr_bank,
    input  wire [6:0]   wr_row,
    input  wire [127:0] wr_data,

    // ime port
    input  wire         ime_en,
    input  wire [5:0]   ime_dy,
    input  wire [6:0]   ime_mbx,
    input  wire [6:0]   ime_wmb,
    input  wire [1:0]   ime_base,
    output reg  [639:0] ime_data,

    // fme port
    input  wire         fme_en,
    input  wire         fme_chroma,
    input  wire [6:0]   fme_dy,
    input  wire [7:0]   fme_dx,
    input  wire [6:0]   fme_mbx,
    input  wire [6:0]   fme_wmb,
    input  wire [1:0]   fme_base,
    output wire [255:0] fme_data,

    // md port
    input  wire         md_valid,
    output wire         md_ready,
    input  wire         md_chroma,
    input  wire [6:0]   md_dy,
    input  wire [7:0]   md_dx,
    input  wire [6:0]   md_mbx,
    input  wire [6:0]   md_wmb,
    input  wire [1:0]   md_base,
    output wire         md_rvalid,
    output wire [255:0] md_data
);

    localparam NBANK    = 16;
    localparam LUMA_ROWS = 56;
    localparam ALL_ROWS  = 84;

    integer i;
    integer j;
    integer s;
    integer c;
    integer b;
    integer a;

    // strip to bank: the group entry follows the row's first group entry
    /* verilator lint_off UNUSEDSIGNAL */
    function [3:0] bank_of;
        input [6:0] strip;
        input [1:0] base;
        begin
            bank_of = {base + strip[3:2], strip[1:0]};
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    function [6:0] clamp_strip;
        input signed [8:0] strip;
        input [6:0]        wmb;
        begin
            if (strip < 9'sd0) begin
                clamp_strip = 7'd0;
            end else if (strip > $signed({2'b00, wmb}) - 9'sd1) begin
                clamp_strip = wmb - 7'd1;
            end else begin
                clamp_strip = strip[6:0];
            end
        end
    endfunction

    // BANKS
    wire [127:0] ime_rdata [0:NBANK-1];
    wire [127:0] cpy_rdata [0:NBANK-1];
    reg  [NBANK-1:0] ime_bank_en;
    reg  [NBANK-1:0] cpy_bank_en;
    reg  [6:0]       cpy_bank_addr [0:NBANK-1];

    genvar gb;
    generate
        for (gb = 0; gb < NBANK; gb = gb + 1) begin : g_bank
            gv_ram_1r1w #(
                .WIDTH (128),
                .DEPTH (LUMA_ROWS)
            ) u_ime_bank (
                .clk     (clk),
                .wr_en   (wr_en && wr_bank == gb && wr_row < LUMA_ROWS),
                .wr_addr (wr_row[5:0]),
                .wr_data (wr_data),
                .rd_en   (ime_bank_en[gb]),
                .rd_addr (ime_dy + 6'd4),
                .rd_data (ime_rdata[gb])
            );

            gv_ram_1r1w #(
                .WIDTH (128),
                .DEPTH (ALL_ROWS)
            ) u_cpy_bank (
                .clk     (clk),
                .wr_en   (wr_en && wr_bank == gb),
                .wr_addr (wr_row),
                .wr_data (wr_data),
                .rd_en   (cpy_bank_en[gb]),
                .rd_addr (cpy_bank_addr[gb]),
                .rd_data (cpy_rdata[gb])
            );
        end
    endgenerate

    // IME STRIPS
    reg  [3:0] ime_bank  [0:4];
    reg  [1:0] ime_mode  [0:4];     // 0 inside, 1 left of the picture, 2 right of it
    reg  [3:0] ime_bank_reg [0:4];
    reg  [1:0] ime_mode_reg [0:4];
    reg        ime_en_reg;
    reg signed [8:0] ime_strip;

    always @(*) begin
        ime_bank_en = {NBANK{1'b0}};
        for (i = 0; i < 5; i = i + 1) begin
            ime_strip   = $signed({2'b00, ime_mbx}) - 9'sd2 + $signed({6'd0, i[2:0]});
            ime_bank[i] = bank_of(clamp_strip(ime_strip, ime_wmb), ime_base);
            ime_mode[i] = (ime_strip < 9'sd0) ? 2'd1 : (ime_strip > $signed({2'b00, ime_wmb}) - 9'sd1) ? 2'd2 : 2'd0;
            if (ime_en) begin
                ime_bank_en[ime_bank[i]] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ime_en_reg <= 1'b0;
        end else begin
            ime_en_reg <= ime_en;
        end
    end

    always @(posedge clk) begin
        for (j = 0; j < 5; j = j + 1) begin
            ime_bank_reg[j] <= ime_bank[j];
            ime_mode_reg[j] <= ime_mode[j];
        end
    end

    // strips outside the picture repeat its edge column
    genvar gk;
    generate
        for (gk = 0; gk < 5; gk = gk + 1) begin : g_ime_strip
            wire [127:0] strip_data = ime_rdata[ime_bank_reg[gk]];

            always @(posedge clk) begin
                if (ime_en_reg) begin
                    case (ime_mode_reg[gk])
                        2'd1:    ime_data[gk*128 +: 128] <= {16{strip_data[7:0]}};
                        2'd2:    ime_data[gk*128 +: 128] <= {16{strip_data[127:120]}};
                        default: ime_data[gk*128 +: 128] <= strip_data;
                    endcase
                end
            end
        end
    endgenerate

    // FME AND MD ADDRESSING
    wire signed [13:0] fme_c0;
    wire [1:0]         fme_t0;
    wire [6:0]         fme_row;
    wire [3:0]         fme_bank [0:2];
    wire signed [13:0] md_c0;
    wire [1:0]         md_t0;
    wire [6:0]         md_row;
    wire [3:0]         md_bank [0:2];

    gv_fetch_win_addr u_fme_addr (
        .chroma (fme_chroma),
        .dy     (fme_dy),
        .dx     (fme_dx),
        .mbx    (fme_mbx),
        .wmb    (fme_wmb),
        .base   (fme_base),
        .c0     (fme_c0),
        .t0     (fme_t0),
        .row    (fme_row),
        .bank0  (fme_bank[0]),
        .bank1  (fme_bank[1]),
        .bank2  (fme_bank[2])
    );

    gv_fetch_win_addr u_md_addr (
        .chroma (md_chroma),
        .dy     (md_dy),
        .dx     (md_dx),
        .mbx    (md_mbx),
        .wmb    (md_wmb),
        .base   (md_base),
        .c0     (md_c0),
        .t0     (md_t0),
        .row    (md_row),
        .bank0  (md_bank[0]),
        .bank1  (md_bank[1]),
        .bank2  (md_bank[2])
    );

    // REQUEST STAGE
    // The column arithmetic and bank selection take most of a cycle, so both ports register
    // their result before the banks are addressed. A held MD request keeps its stage.
    reg                fme_s1_en_reg;
    reg                fme_s1_chroma_reg;
    reg signed [13:0]  fme_s1_c0_reg;
    reg [1:0]          fme_s1_t0_reg;
    reg [6:0]          fme_s1_row_reg;
    reg [6:0]          fme_s1_wmb_reg;
    reg [3:0]          fme_s1_bank_reg [0:2];
    reg                md_s1_valid_reg;
    reg                md_s1_chroma_reg;
    reg signed [13:0]  md_s1_c0_reg;
    reg [1:0]          md_s1_t0_reg;
    reg [6:0]          md_s1_row_reg;
    reg [6:0]          md_s1_wmb_reg;
    reg [3:0]          md_s1_bank_reg [0:2];
    reg                md_conflict;
    wire               md_fire;
    wire               md_take;

    always @(posedge clk) begin
        if (!rst_n) begin
            fme_s1_en_reg   <= 1'b0;
            md_s1_valid_reg <= 1'b0;
        end else begin
            fme_s1_en_reg <= fme_en;
            if (md_ready) begin
                md_s1_valid_reg <= md_valid;
            end
        end
    end

    always @(posedge clk) begin
        fme_s1_chroma_reg <= fme_chroma;
        fme_s1_c0_reg     <= fme_c0;
        fme_s1_t0_reg     <= fme_t0;
        fme_s1_row_reg    <= fme_row;
        fme_s1_wmb_reg    <= fme_wmb;
        for (s = 0; s < 3; s = s + 1) begin
            fme_s1_bank_reg[s] <= fme_bank[s];
        end
        if (md_take) begin
            md_s1_chroma_reg <= md_chroma;
            md_s1_c0_reg     <= md_c0;
            md_s1_t0_reg     <= md_t0;
            md_s1_row_reg    <= md_row;
            md_s1_wmb_reg    <= md_wmb;
            for (s = 0; s < 3; s = s + 1) begin
                md_s1_bank_reg[s] <= md_bank[s];
            end
        end
    end

    // BANK ADDRESS
    // MD yields whenever FME reads a bank it needs
    always @(*) begin
        md_conflict = 1'b0;
        for (c = 0; c < 9; c = c + 1) begin
            if (fme_s1_en_reg && fme_s1_bank_reg[c / 3] == md_s1_bank_reg[c % 3]) begin
                md_conflict = 1'b1;
            end
        end
    end

    assign md_fire  = md_s1_valid_reg && !md_conflict;
    assign md_ready = !md_s1_valid_reg || !md_conflict;
    assign md_take  = md_valid && md_ready;

    always @(*) begin
        cpy_bank_en = {NBANK{1'b0}};
        for (b = 0; b < NBANK; b = b + 1) begin
            cpy_bank_addr[b] = fme_s1_row_reg;
        end
        for (b = 0; b < 3; b = b + 1) begin
            if (md_fire) begin
                cpy_bank_en[md_s1_bank_reg[b]]   = 1'b1;
                cpy_bank_addr[md_s1_bank_reg[b]] = md_s1_row_reg;
            end
        end
        for (b = 0; b < 3; b = b + 1) begin
            if (fme_s1_en_reg) begin
                cpy_bank_en[fme_s1_bank_reg[b]]   = 1'b1;
                cpy_bank_addr[fme_s1_bank_reg[b]] = fme_s1_row_reg;
            end
        end
    end

    // FME AND MD ALIGNMENT
    reg                fme_en_reg;
    reg                fme_chroma_reg;
    reg signed [13:0]  fme_c0_reg;
    reg [1:0]          fme_t0_reg;
    reg [6:0]          fme_wmb_reg;
    reg [3:0]          fme_bank_reg [0:2];
    reg                md_fire_reg;
    reg                md_chroma_reg;
    reg signed [13:0]  md_c0_reg;
    reg [1:0]          md_t0_reg;
    reg [6:0]          md_wmb_reg;
    reg [3:0]          md_bank_reg [0:2];

    always @(posedge clk) begin
        if (!rst_n) begin
            fme_en_reg  <= 1'b0;
            md_fire_reg <= 1'b0;
        end else begin
            fme_en_reg  <= fme_s1_en_reg;
            md_fire_reg <= md_fire;
        end
    end

    always @(posedge clk) begin
        fme_chroma_reg <= fme_s1_chroma_reg;
        fme_c0_reg     <= fme_s1_c0_reg;
        fme_t0_reg     <= fme_s1_t0_reg;
        fme_wmb_reg    <= fme_s1_wmb_reg;
        md_chroma_reg  <= md_s1_chroma_reg;
        md_c0_reg      <= md_s1_c0_reg;
        md_t0_reg      <= md_s1_t0_reg;
        md_wmb_reg     <= md_s1_wmb_reg;
        for (a = 0; a < 3; a = a + 1) begin
            fme_bank_reg[a] <= fme_s1_bank_reg[a];
            md_bank_reg[a]  <= md_s1_bank_reg[a];
        end
    end

    gv_fetch_win_align u_fme_align (
        .clk    (clk),
        .en     (fme_en_reg),
        .chroma (fme_chroma_reg),
        .c0     (fme_c0_reg),
        .t0     (fme_t0_reg),
        .wmb    (fme_wmb_reg),
        .strips ({cpy_rdata[fme_bank_reg[2]], cpy_rdata[fme_bank_reg[1]], cpy_rdata[fme_bank_reg[0]]}),
        .data   (fme_data)
    );

    gv_fetch_win_align u_md_align (
        .clk    (clk),
        .en     (md_fire_reg),
        .chroma (md_chroma_reg),
        .c0     (md_c0_reg),
        .t0     (md_t0_reg),
        .wmb    (md_wmb_reg),
        .strips ({cpy_rdata[md_bank_reg[2]], cpy_rdata[md_bank_reg[1]], cpy_rdata[md_bank_reg[0]]}),
        .data   (md_data)
    );

    reg md_rvalid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            md_rvalid_reg <= 1'b0;
        end else begin
            md_rvalid_reg <= md_fire_reg;
        end
    end

    assign md_rvalid = md_rvalid_reg;

endmodule
