// Row SADs over 65 horizontal offsets, accumulated into partition SADs for the four min trees
module gv_ime_sad (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              row_valid,
    input  wire [3:0]        row_index,     // current MB row 0..15
    input  wire [5:0]        row_dy,        // vertical offset index 0..32
    input  wire [16*8-1:0]   cur_row,
    input  wire [80*8-1:0]   ref_row,       // window columns 0..79
    output wire [3:0]        feed_valid,    // one bit per tree
    output wire [4*6-1:0]    feed_part,
    output wire [5:0]        feed_dy,
    output wire [4*65*16-1:0] feed_sad,
    output wire [65*16-1:0]  full_sad,      // 16x16 SADs of the group in slot 3
    output wire              full_valid,
    output wire [5:0]        full_dy
);

    localparam LANES  = 65;
    localparam PIX_W  = 8;
    localparam ROW_W  = 10;
    localparam S4_W   = 12;
    localparam S8_W   = 13;
    localparam S88_W  = 14;
    localparam S168_W = 15;
    localparam SAD_W  = 16;

    genvar lane;
    genvar bx;

    // ROW SAD
    reg [ROW_W-1:0] row_sad_reg [0:LANES-1][0:3];
    reg             row_valid_reg;
    reg [3:0]       row_index_reg;
    reg [5:0]       row_dy_reg;

    function [PIX_W-1:0] abs_diff;
        input [PIX_W-1:0] first;
        input [PIX_W-1:0] second;
        begin
            abs_diff = (first > second) ? first - second : second - first;
        end
    endfunction

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_row_lane
            for (bx = 0; bx < 4; bx = bx + 1) begin : g_row_block
                wire [ROW_W-1:0] sum;

                assign sum = {2'b00, abs_diff(cur_row[(4*bx+0)*PIX_W +: PIX_W], ref_row[(lane+4*bx+0)*PIX_W +: PIX_W])}
                           + {2'b00, abs_diff(cur_row[(4*bx+1)*PIX_W +: PIX_W], ref_row[(lane+4*bx+1)*PIX_W +: PIX_W])}
                           + {2'b00, abs_diff(cur_row[(4*bx+2)*PIX_W +: PIX_W], ref_row[(lane+4*bx+2)*PIX_W +: PIX_W])}
                           + {2'b00, abs_diff(cur_row[(4*bx+3)*PIX_W +: PIX_W], ref_row[(lane+4*bx+3)*PIX_W +: PIX_W])};

                always @(posedge clk) begin
                    row_sad_reg[lane][bx] <= sum;
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        row_index_reg <= row_index;
        row_dy_reg    <= row_dy;
    end

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            row_valid_reg <= 1'b0;
        end else begin
            row_valid_reg <= row_valid;
        end
    end

    // 4X4 ACCUMULATION
    // Rows arrive back to back, so a group of four rows completes every fourth cycle.
    reg [S4_W-1:0] acc_reg [0:LANES-1][0:3];
    reg [S4_W-1:0] s4_reg  [0:LANES-1][0:3];
    reg            group_done;
    reg [1:0]      group_by;

    always @(*) begin
        group_done = row_valid_reg && (row_index_reg[1:0] == 2'd3);
        group_by   = row_index_reg[3:2];
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_acc_lane
            for (bx = 0; bx < 4; bx = bx + 1) begin : g_acc_block
                wire [S4_W-1:0] sum;

                assign sum = ((row_index_reg[1:0] == 2'd0) ? {S4_W{1'b0}} : acc_reg[lane][bx])
                           + {{(S4_W-ROW_W){1'b0}}, row_sad_reg[lane][bx]};

                always @(posedge clk) begin
                    if (row_valid_reg) begin
                        acc_reg[lane][bx] <= sum;
                    end
                    if (group_done) begin
                        s4_reg[lane][bx] <= sum;
                    end
                end
            end
        end
    endgenerate

    // GROUP TIMING
    // slot_reg[k] marks the k-th cycle after a group completed.
    reg [3:0] slot_reg;
    reg [1:0] slot_by_reg [0:3];
    reg [5:0] slot_dy_reg [0:3];
    reg       d1_en;
    reg       d2_en;

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            slot_reg <= 4'd0;
        end else begin
            slot_reg <= {slot_reg[2:0], group_done};
        end
    end

    integer k;

    always @(posedge clk) begin
        slot_by_reg[0] <= group_by;
        slot_dy_reg[0] <= row_dy_reg;
        for (k = 1; k < 4; k = k + 1) begin
            slot_by_reg[k] <= slot_by_reg[k-1];
            slot_dy_reg[k] <= slot_dy_reg[k-1];
        end
    end

    always @(*) begin
        d1_en = slot_reg[0];
        d2_en = slot_reg[1];
    end

    // DERIVED PARTITIONS
    // s4 holds for slot 0, the first derived set for slots 0 to 3 and the second for slots 1 to 3.
    reg [S4_W-1:0]   prev4_reg  [0:LANES-1][0:3];
    reg [S8_W-1:0]   prev84_reg [0:LANES-1][0:1];
    reg [S8_W-1:0]   s84_reg    [0:LANES-1][0:1];
    reg [S8_W-1:0]   s48_reg    [0:LANES-1][0:3];
    reg [S88_W-1:0]  s88_reg    [0:LANES-1][0:1];
    reg [S88_W-1:0]  top88_reg  [0:LANES-1][0:1];
    reg [S168_W-1:0] top168_reg [0:LANES-1];
    reg [S168_W-1:0] s168_reg   [0:LANES-1];
    reg [S168_W-1:0] s816_reg   [0:LANES-1][0:1];
    reg [SAD_W-1:0]  s1616_reg  [0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_derive_lane
            wire [S8_W-1:0]   pair0;
            wire [S8_W-1:0]   pair1;
            wire [S168_W-1:0] half;

            assign pair0 = {1'b0, s4_reg[lane][0]} + {1'b0, s4_reg[lane][1]};
            assign pair1 = {1'b0, s4_reg[lane][2]} + {1'b0, s4_reg[lane][3]};
            assign half  = {1'b0, s88_reg[lane][0]} + {1'b0, s88_reg[lane][1]};

            always @(posedge clk) begin
                if (d1_en) begin
                    s84_reg[lane][0]    <= pair0;
                    s84_reg[lane][1]    <= pair1;
                    s88_reg[lane][0]    <= {1'b0, pair0} + {1'b0, prev84_reg[lane][0]};
                    s88_reg[lane][1]    <= {1'b0, pair1} + {1'b0, prev84_reg[lane][1]};
                    prev84_reg[lane][0] <= pair0;
                    prev84_reg[lane][1] <= pair1;
                    for (k = 0; k < 4; k = k + 1) begin
                        s48_reg[lane][k]   <= {1'b0, s4_reg[lane][k]} + {1'b0, prev4_reg[lane][k]};
                        prev4_reg[lane][k] <= s4_reg[lane][k];
                    end
                end
                if (d2_en) begin
                    s168_reg[lane]    <= half;
                    s816_reg[lane][0] <= {1'b0, s88_reg[lane][0]} + {1'b0, top88_reg[lane][0]};
                    s816_reg[lane][1] <= {1'b0, s88_reg[lane][1]} + {1'b0, top88_reg[lane][1]};
                    s1616_reg[lane]   <= {1'b0, half} + {1'b0, top168_reg[lane]};
                    if (slot_by_reg[1] == 2'd1) begin
                        top88_reg[lane][0] <= s88_reg[lane][0];
                        top88_reg[lane][1] <= s88_reg[lane][1];
                        top168_reg[lane]   <= half;
                    end
                end
            end
        end
    endgenerate

    // TREE FEED
    // Slot 0 takes the 4x4 SADs, slot 1 the 8x4 and left 4x8, slot 2 the right 4x8 and 8x8,
    // slot 3 the 16x8, 8x16 and 16x16 SADs.
    reg [3:0] valid_sel;
    reg [5:0] part_sel [0:3];
    reg [1:0] sel_slot;
    reg [1:0] sel_by;
    reg [5:0] sel_dy;
    reg [5:0] block8;

    always @(*) begin
        sel_slot = 2'd0;
        sel_by   = slot_by_reg[0];
        sel_dy   = slot_dy_reg[0];
        if (slot_reg[1]) begin
            sel_slot = 2'd1;
            sel_by   = slot_by_reg[1];
            sel_dy   = slot_dy_reg[1];
        end
        if (slot_reg[2]) begin
            sel_slot = 2'd2;
            sel_by   = slot_by_reg[2];
            sel_dy   = slot_dy_reg[2];
        end
        if (slot_reg[3]) begin
            sel_slot = 2'd3;
            sel_by   = slot_by_reg[3];
            sel_dy   = slot_dy_reg[3];
        end

        block8    = {4'd0, sel_by[1], 1'b0};
        valid_sel = 4'd0;
        for (k = 0; k < 4; k = k + 1) begin
            part_sel[k] = 6'd0;
        end
        case (sel_slot)
            2'd0: begin
                valid_sel = {4{slot_reg[0]}};
                for (k = 0; k < 4; k = k + 1) begin
                    part_sel[k] = 6'd25 + 6'd4 * (block8 + {5'd0, k[1]}) + {4'd0, sel_by[0], k[0]};
                end
            end
            2'd1: begin
                valid_sel = sel_by[0] ? 4'b1111 : 4'b0011;
                part_sel[0] = 6'd9 + 6'd2 * block8 + {5'd0, sel_by[0]};
                part_sel[1] = 6'd9 + 6'd2 * (block8 + 6'd1) + {5'd0, sel_by[0]};
                part_sel[2] = 6'd17 + 6'd2 * block8;
                part_sel[3] = 6'd17 + 6'd2 * block8 + 6'd1;
            end
            2'd2: begin
                valid_sel = sel_by[0] ? 4'b1111 : 4'b0000;
                part_sel[0] = 6'd17 + 6'd2 * (block8 + 6'd1);
                part_sel[1] = 6'd17 + 6'd2 * (block8 + 6'd1) + 6'd1;
                part_sel[2] = 6'd5 + block8;
                part_sel[3] = 6'd5 + block8 + 6'd1;
            end
            default: begin
                valid_sel = (sel_by == 2'd3) ? 4'b1111 : ((sel_by == 2'd1) ? 4'b0001 : 4'b0000);
                part_sel[0] = 6'd1 + {5'd0, sel_by[1]};
                part_sel[1] = 6'd3;
                part_sel[2] = 6'd4;
                part_sel[3] = 6'd0;
            end
        endcase
    end

    genvar tree;

    generate
        for (tree = 0; tree < 4; tree = tree + 1) begin : g_feed_tree
            assign feed_valid[tree]          = valid_sel[tree];
            assign feed_part[tree*6 +: 6]    = part_sel[tree];

            localparam PAIR = (tree < 2) ? tree : tree - 2;

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_feed_lane
                reg [SAD_W-1:0] value;

                always @(*) begin
                    case (sel_slot)
                        2'd0: value = {{(SAD_W-S4_W){1'b0}}, s4_reg[lane][tree]};
                        2'd1: value = (tree < 2) ? {{(SAD_W-S8_W){1'b0}}, s84_reg[lane][PAIR]}
                                                 : {{(SAD_W-S8_W){1'b0}}, s48_reg[lane][PAIR]};
                        2'd2: value = (tree < 2) ? {{(SAD_W-S8_W){1'b0}}, s48_reg[lane][2 + PAIR]}
                                                 : {{(SAD_W-S88_W){1'b0}}, s88_reg[lane][PAIR]};
                        default: begin
                            if (tree == 0) begin
                                value = {1'b0, s168_reg[lane]};
                            end else if (tree == 3) begin
                                value = s1616_reg[lane];
                            end else begin
                                value = {1'b0, s816_reg[lane][PAIR == 0 ? 1 : 0]};
                            end
                        end
                    endcase
                end

                assign feed_sad[(tree*LANES+lane)*SAD_W +: SAD_W] = value;
            end
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_full_lane
            assign full_sad[lane*SAD_W +: SAD_W] = s1616_reg[lane];
        end
    endgenerate

    assign feed_dy    = sel_dy;
    assign full_valid = slot_reg[3] && (slot_by_reg[3] == 2'd3);
    assign full_dy    = slot_dy_reg[3];

endmodule
