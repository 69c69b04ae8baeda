// Residual blocks of the CABAC binarizer, read ahead and turned into significance maps and level lists
`include "gv_defs.vh"

module gv_bsw_cabac_bins_blk (
    input  wire                  clk,
    input  wire                  rst_n,

    input  wire                  start,        // first cycle of a macroblock, with coded_blocks and is_i16
    input  wire [26:0]           coded_blocks, // in syntax order, I16 DC first
    input  wire                  is_i16,
    input  wire                  buf_sel,
    input  wire [53:0]           cbf_inc,      // by block index, valid from the cycle after start

    output wire                  lvl_rd_en,
    output wire                  lvl_rd_buf,
    output wire [`GV_BLK_W-1:0]  lvl_rd_blk,
    input  wire [255:0]          lvl_rd_data,

    output wire                  head_valid,
    input  wire                  head_pop,
    output wire                  head_last,    // last block of the macroblock
    output wire [2:0]            head_cat,
    output wire                  head_coded,   // coded_block_flag
    output wire [8:0]            head_cbf_ctx,
    output wire [4:0]            head_sig_count, // significance map bins minus one
    output wire [29:0]           head_sig_bins,
    output wire [269:0]          head_sig_ctx,
    output wire [255:0]          head_coef,     // nonzero levels in reverse scan order, {sign, |level| - 1}
    output wire [3:0]            head_coef_last // levels minus one
);

    localparam DEPTH   = 4;
    localparam ENTRY_W = 1 + 3 + 1 + 9 + 5 + 30 + 270 + 256 + 4;

    // READ ORDER
    reg  [26:0] pending_reg;
    reg  [2:0]  credit_reg;
    reg  [4:0]  slot;
    reg         slot_found;
    integer     s;

    always @(*) begin
        slot       = 5'd0;
        slot_found = 1'b0;
        for (s = 26; s >= 0; s = s - 1) begin
            if (pending_reg[s]) begin
                slot       = s[4:0];
                slot_found = 1'b1;
            end
        end
    end

    wire       issue      = slot_found && (credit_reg != 3'd0);
    wire [4:0] slot_block = (slot == 5'd0) ? 5'd16 : (slot <= 5'd16 ? slot - 5'd1 : slot);
    wire       slot_last  = (pending_reg & ~(27'd1 << slot)) == 27'd0;
    wire [2:0] slot_cat   = (slot == 5'd0) ? 3'd0 : (slot <= 5'd16 ? (is_i16 ? 3'd1 : 3'd2) :
                            (slot <= 5'd18 ? 3'd3 : 3'd4));

    always @(posedge clk) begin
        if (!rst_n) begin
            pending_reg <= 27'd0;
        end else if (start) begin
            pending_reg <= coded_blocks;
        end else if (issue) begin
            pending_reg <= pending_reg & ~(27'd1 << slot);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            credit_reg <= DEPTH[2:0];
        end else begin
            credit_reg <= credit_reg - {2'd0, issue} + {2'd0, head_pop};
        end
    end

    assign lvl_rd_en  = issue;
    assign lvl_rd_buf = buf_sel;
    assign lvl_rd_blk = slot_block;

    // LEVELS OF THE BLOCK
    reg         read_valid_reg;
    reg  [4:0]  read_block_reg;
    reg  [2:0]  read_cat_reg;
    reg         read_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            read_block_reg <= slot_block;
            read_cat_reg   <= slot_cat;
            read_last_reg  <= slot_last;
        end
    end

    reg  [15:0]  nz;
    reg  [255:0] mag;
    reg  [15:0]  level;
    /* verilator lint_off UNUSEDSIGNAL */
    // |level| - 1 is at most 32767, so bit 15 is always 0
    reg  [15:0]  level_less;
    /* verilator lint_on UNUSEDSIGNAL */
    integer      i;

    wire [4:0] coeff_max = (read_cat_reg == 3'd3) ? 5'd4 :
                           ((read_cat_reg == 3'd1 || read_cat_reg == 3'd4) ? 5'd15 : 5'd16);

    always @(*) begin
        for (i = 0; i < 16; i = i + 1) begin
            level = lvl_rd_data[16*i +: 16];
            nz[i] = (level != 16'd0) && (i < coeff_max);
            level_less = (level[15] ? (~level + 16'd1) : level) - 16'd1;
            mag[16*i +: 16] = {level[15], level_less[14:0]};
        end
    end

    reg         map_valid_reg;
    reg  [4:0]  map_block_reg;
    reg  [2:0]  map_cat_reg;
    reg         map_last_reg;
    reg  [15:0] map_nz_reg;
    reg  [255:0] map_mag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            map_valid_reg <= 1'b0;
        end else begin
            map_valid_reg <= read_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (read_valid_reg) begin
            map_block_reg <= read_block_reg;
            map_cat_reg   <= read_cat_reg;
            map_last_reg  <= read_last_reg;
            map_nz_reg    <= nz;
            map_mag_reg   <= mag;
        end
    end

    // SIGNIFICANCE MAP AND LEVEL LIST
    reg  [8:0]   sig_base, last_base;
    reg  [29:0]  sig_bins;
    reg  [269:0] sig_ctx;
    reg  [4:0]   sig_count;
    reg  [255:0] coef;
    reg  [4:0]   fill, coef_fill;
    reg  [3:0]   last_pos;
    reg  [3:0]   position_inc;
    reg          done;

    wire [4:0] map_max = (map_cat_reg == 3'd3) ? 5'd4 :
                         ((map_cat_reg == 3'd1 || map_cat_reg == 3'd4) ? 5'd15 : 5'd16);

    always @(*) begin
        case (map_cat_reg)
            3'd0:    begin sig_base = 9'd105; last_base = 9'd166; end
            3'd1:    begin sig_base = 9'd120; last_base = 9'd181; end
            3'd2:    begin sig_base = 9'd134; last_base = 9'd195; end
            3'd3:    begin sig_base = 9'd149; last_base = 9'd210; end
            default: begin sig_base = 9'd152; last_base = 9'd213; end
        endcase

        last_pos = 4'd0;
        for (i = 0; i < 16; i = i + 1) begin
            if (map_nz_reg[i]) last_pos = i[3:0];
        end

        sig_bins = 30'd0;
        sig_ctx  = 270'd0;
        fill     = 5'd0;
        done     = 1'b0;
        for (i = 0; i < 15; i = i + 1) begin
            position_inc = (map_cat_reg == 3'd3 && i > 2) ? 4'd2 : i[3:0];
            if (!done && i < {27'd0, map_max} - 32'd1) begin
                sig_bins[fill]         = map_nz_reg[i];
                sig_ctx[9*fill +: 9]   = sig_base + {5'd0, position_inc};
                fill = fill + 5'd1;
                if (map_nz_reg[i]) begin
                    sig_bins[fill]       = (i[3:0] == last_pos);
                    sig_ctx[9*fill +: 9] = last_base + {5'd0, position_inc};
                    fill = fill + 5'd1;
                    if (i[3:0] == last_pos) done = 1'b1;
                end
            end
        end
        sig_count = fill - 5'd1;

        coef      = 256'd0;
        coef_fill = 5'd0;
        for (i = 15; i >= 0; i = i - 1) begin
            if (map_nz_reg[i]) begin
                coef[16*coef_fill[3:0] +: 16] = map_mag_reg[16*i +: 16];
                coef_fill = coef_fill + 5'd1;
            end
        end
    end

    wire [1:0] map_inc = cbf_inc[2*map_block_reg +: 2];
    wire [8:0] cbf_ctx = 9'd85 + {4'd0, map_cat_reg, 2'd0} + {7'd0, map_inc};

    // QUEUE
    reg  [ENTRY_W-1:0] queue_mem [0:DEPTH-1];
    reg  [1:0]         wr_ptr_reg, rd_ptr_reg;
    reg  [2:0]         fill_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= 2'd0;
            rd_ptr_reg <= 2'd0;
            fill_reg   <= 3'd0;
        end else begin
            if (map_valid_reg) wr_ptr_reg <= wr_ptr_reg + 2'd1;
            if (head_pop)      rd_ptr_reg <= rd_ptr_reg + 2'd1;
            fill_reg <= fill_reg + {2'd0, map_valid_reg} - {2'd0, head_pop};
        end
    end

    always @(posedge clk) begin
        if (map_valid_reg) begin
            queue_mem[wr_ptr_reg] <= {coef_fill[3:0] - 4'd1, coef, sig_ctx, sig_bins, sig_count, cbf_ctx, map_nz_reg != 16'd0,
                                      map_cat_reg, map_last_reg};
        end
    end

    wire [ENTRY_W-1:0] head = queue_mem[rd_ptr_reg];

    assign head_valid     = fill_reg != 3'd0;
    assign head_last      = head[0];
    assign head_cat       = head[3:1];
    assign head_coded     = head[4];
    assign head_cbf_ctx   = head[13:5];
    assign head_sig_count = head[18:14];
    assign head_sig_bins  = head[48:19];
    assign head_sig_ctx   = head[318:49];
    assign head_coef      = head[574:319];
    assign head_coef_last = head[578:575];

endmodule
