// Neighbour data of the CABAC binarizer and the ctxIdxInc terms of one macroblock
`include "gv_defs.vh"

module gv_bsw_cabac_bins_nbr (
    input  wire               clk,
    input  wire               rst_n,

    input  wire               load,          // record accepted, line buffer read at load_mb_x
    input  wire [6:0]         load_mb_x,
    input  wire               setup,         // record held in rec, terms computed this cycle
    input  wire               commit,        // macroblock done, its data becomes the neighbours'
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the binarizer are read
    input  wire [`GV_R_W-1:0] rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [6:0]         mb_x,
    input  wire [6:0]         width_mbs,

    output reg  [1:0]         skip_inc,
    output reg  [1:0]         type_inc,      // mb_type bin 0 of I slices
    output reg  [1:0]         chroma_inc,
    output reg  [7:0]         cbp_luma_inc,  // 2 bits per 8x8
    output reg  [3:0]         cbp_chroma_inc,// bin 0, bin 1
    output reg                qpd_inc,
    output reg  [53:0]        cbf_inc,       // 2 bits per block index
    output reg  [63:0]        mvd_inc        // 2 bits per component of each mvd pair, x first
);

    localparam [2:0] CLASS_SKIP  = 3'd0;
    localparam [2:0] CLASS_INTER = 3'd1;
    localparam [2:0] CLASS_I4    = 3'd2;
    localparam [2:0] CLASS_I16   = 3'd3;
    localparam [2:0] CLASS_PCM   = 3'd4;

    localparam LINE_W = 3 + 1 + 4 + 2 + 4 + 3 + 4 + 48;

    // RECORD FIELDS
    wire       is_skip  = rec[`GV_R_SKIP];
    wire       is_intra = rec[`GV_R_INTRA];
    wire       is_i16   = rec[`GV_R_I16];
    wire       is_pcm   = rec[`GV_R_PCM];
    wire [1:0] mb_type  = rec[`GV_R_MBTYPE_LSB +: 2];   // the P types
    wire [7:0] sub_type = rec[`GV_R_SUBTYPE_LSB +: 8];
    wire [1:0] cmode    = rec[`GV_R_CMODE_LSB +: 2];
    wire [5:0] cbp      = rec[`GV_R_CBP_LSB +: 6];
    wire [6:0] dqp      = rec[`GV_R_DQP_LSB +: 7];
    wire       slice_start = rec[`GV_R_SLICE_START];

    wire [2:0] cur_class = is_skip ? CLASS_SKIP : is_pcm ? CLASS_PCM : is_i16 ? CLASS_I16 :
                           is_intra ? CLASS_I4 : CLASS_INTER;
    wire       is_inter  = !is_skip && !is_intra;

    // DECODING ORDER TO RASTER
    function [3:0] raster_of;
        input [3:0] blk;
        begin
            raster_of = {blk[3], blk[1], blk[2], blk[0]};
        end
    endfunction

    // OWN DATA
    reg  [3:0]   own_cbp_luma;
    reg  [1:0]   own_cbp_chroma;
    reg          own_cmode;
    reg  [26:0]  own_flag;
    reg  [191:0] own_amvd;      // raster 4x4, x then y, 6 bits each
    reg  [3:0]   part_of [0:15];
    reg  [3:0]   corner_of [0:15];
    reg  [4:0]   part_count;
    reg  [10:0]  comp_value;
    reg  [10:0]  comp_abs;
    integer      b, k, i, c;

    always @(*) begin
        own_cbp_luma   = is_pcm ? 4'hF : (is_skip ? 4'h0 : cbp[3:0]);
        own_cbp_chroma = is_pcm ? 2'd2 : (is_skip ? 2'd0 : cbp[5:4]);
        own_cmode      = (cur_class == CLASS_I4 || cur_class == CLASS_I16) && cmode != 2'd0;

        for (b = 0; b < 27; b = b + 1) begin
            if (is_pcm) begin
                own_flag[b] = 1'b1;
            end else if (is_skip) begin
                own_flag[b] = 1'b0;
            end else if (b < 16) begin
                own_flag[b] = cbp[b >> 2] && rec[`GV_R_TC_LSB + 5*b +: 5] != 5'd0;
            end else if (b == 16) begin
                own_flag[b] = is_i16 && rec[`GV_R_TC_LSB + 5*b +: 5] != 5'd0;
            end else if (b < 19) begin
                own_flag[b] = cbp[5:4] != 2'd0 && rec[`GV_R_TC_LSB + 5*b +: 5] != 5'd0;
            end else begin
                own_flag[b] = cbp[5:4] == 2'd2 && rec[`GV_R_TC_LSB + 5*b +: 5] != 5'd0;
            end
        end

        // partition of each raster 4x4, and the top-left 4x4 of each partition
        part_count = 5'd0;
        for (i = 0; i < 16; i = i + 1) begin
            part_of[i]   = 4'd0;
            corner_of[i] = 4'd0;
        end
        case (mb_type)
            2'd0: begin
                part_count = 5'd1;
            end
            2'd1: begin
                for (i = 8; i < 16; i = i + 1) part_of[i] = 4'd1;
                corner_of[1] = 4'd8;
                part_count = 5'd2;
            end
            2'd2: begin
                for (i = 0; i < 16; i = i + 1) part_of[i] = {3'd0, i[1]};
                corner_of[1] = 4'd2;
                part_count = 5'd2;
            end
            default: begin
                for (k = 0; k < 4; k = k + 1) begin
                    for (i = 0; i < 4; i = i + 1) begin
                        // raster index of 4x4 i of 8x8 k
                        c = 8 * (k / 2) + 2 * (k % 2) + 4 * (i / 2) + (i % 2);
                        case (sub_type[2*k +: 2])
                            2'd0: part_of[c] = part_count[3:0];
                            2'd1: part_of[c] = part_count[3:0] + {3'd0, i[1]};
                            2'd2: part_of[c] = part_count[3:0] + {3'd0, i[0]};
                            default: part_of[c] = part_count[3:0] + i[3:0];
                        endcase
                        if ((sub_type[2*k +: 2] == 2'd0 && i == 0) ||
                            (sub_type[2*k +: 2] == 2'd1 && i % 2 == 0) ||
                            (sub_type[2*k +: 2] == 2'd2 && i < 2) ||
                            (sub_type[2*k +: 2] == 2'd3)) begin
                            corner_of[part_of[c]] = c[3:0];
                        end
                    end
                    case (sub_type[2*k +: 2])
                        2'd0:    part_count = part_count + 5'd1;
                        2'd3:    part_count = part_count + 5'd4;
                        default: part_count = part_count + 5'd2;
                    endcase
                end
            end
        endcase

        for (i = 0; i < 16; i = i + 1) begin
            for (c = 0; c < 2; c = c + 1) begin
                comp_value = rec[`GV_R_MVD_LSB + 22*part_of[i] + 11*c +: 11];
                comp_abs   = comp_value[10] ? (~comp_value + 11'd1) : comp_value;
                if (!is_inter) begin
                    own_amvd[12*i + 6*c +: 6] = 6'd0;
                end else begin
                    own_amvd[12*i + 6*c +: 6] = (comp_abs > 11'd33) ? 6'd33 : comp_abs[5:0];
                end
            end
        end
    end

    wire own_qpd = !is_skip && !is_pcm && (is_i16 || cbp != 6'd0) && dqp != 7'd0;

    // LINE BUFFER AND LEFT NEIGHBOUR
    // A neighbour entry holds the class, chroma mode bit, luma and chroma pattern, the luma flags
    // of its bottom row or right column, the three DC flags, the chroma AC flags and the clipped
    // mvd of its bottom row or right column.
    reg  [47:0]       above_mvd_reg;
    reg  [LINE_W-1:0] left_reg;
    reg               prev_qpd_reg;
    reg  [7:0]        run_reg;       // macroblocks of the slice before this one, saturated
    reg               forward_reg;
    reg  [LINE_W-1:0] forward_data_reg;
    wire [LINE_W-1:0] line_data;

    wire [LINE_W-1:0] own_bottom = {own_amvd[191:144],
                                    own_flag[26], own_flag[25], own_flag[22], own_flag[21],
                                    own_flag[18:16],
                                    own_flag[15], own_flag[14], own_flag[11], own_flag[10],
                                    own_cbp_chroma, own_cbp_luma, own_cmode, cur_class};
    wire [LINE_W-1:0] own_right  = {own_amvd[191:180], own_amvd[143:132], own_amvd[95:84], own_amvd[47:36],
                                    own_flag[26], own_flag[24], own_flag[22], own_flag[20],
                                    own_flag[18:16],
                                    own_flag[15], own_flag[13], own_flag[7], own_flag[5],
                                    own_cbp_chroma, own_cbp_luma, own_cmode, cur_class};

    gv_ram_1r1w #(
        .WIDTH (LINE_W),
        .DEPTH (`GV_MAX_WIDTH_MBS)
    ) u_line (
        .clk     (clk),
        .wr_en   (commit),
        .wr_addr (mb_x),
        .wr_data (own_bottom),
        .rd_en   (load),
        .rd_addr (load_mb_x),
        .rd_data (line_data)
    );

    // A frame one macroblock wide reads the column that the macroblock before it writes in the
    // same cycle, and the RAM returns the old word, so that write is forwarded.
    always @(posedge clk) begin
        if (load) begin
            forward_reg      <= commit && mb_x == load_mb_x;
            forward_data_reg <= own_bottom;
        end
    end

    wire [LINE_W-1:0] above_now = forward_reg ? forward_data_reg : line_data;

    always @(posedge clk) begin
        if (setup) begin
            above_mvd_reg <= above_now[68:21];
        end
        if (commit) begin
            left_reg <= own_right;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            prev_qpd_reg <= 1'b0;
            run_reg      <= 8'd0;
        end else if (commit) begin
            prev_qpd_reg <= own_qpd;
            run_reg      <= slice_start ? 8'd1 : ((run_reg == 8'd255) ? run_reg : run_reg + 8'd1);
        end
    end

    // AVAILABILITY
    wire [7:0] run_now   = slice_start ? 8'd0 : run_reg;
    wire       left_ok   = (mb_x != 7'd0) && !slice_start;
    wire       above_ok  = run_now >= {1'b0, width_mbs};

    wire [2:0]  left_class  = left_reg[2:0];
    wire        left_cmode  = left_reg[3];
    wire [3:0]  left_luma   = left_reg[7:4];
    wire [1:0]  left_chroma = left_reg[9:8];
    wire [3:0]  left_col    = left_reg[13:10];   // raster rows 0 to 3
    wire [2:0]  left_dc     = left_reg[16:14];   // I16 DC, Cb DC, Cr DC
    wire [3:0]  left_ac     = left_reg[20:17];   // Cb rows 0, 1, Cr rows 0, 1
    wire [47:0] left_mvd    = left_reg[68:21];   // rows 0 to 3, x then y

    wire [2:0]  above_class  = above_now[2:0];
    wire        above_cmode  = above_now[3];
    wire [3:0]  above_luma   = above_now[7:4];
    wire [1:0]  above_chroma = above_now[9:8];
    wire [3:0]  above_row    = above_now[13:10]; // raster columns 0 to 3
    wire [2:0]  above_dc     = above_now[16:14];
    wire [3:0]  above_ac     = above_now[20:17]; // Cb columns 0, 1, Cr columns 0, 1
    wire [47:0] above_mvd    = above_mvd_reg;    // read a cycle later, by the mvd terms

    // TERMS OF THE MACROBLOCK
    reg        cond_left, cond_above;
    reg [1:0]  inc_next [0:26];
    reg [5:0]  mvd_left, mvd_above;
    reg [6:0]  mvd_sum;
    reg [63:0] mvd_inc_next;
    reg [7:0]  cbp_luma_next;
    integer    x, y, p, j, r;

    always @(*) begin
        // an 8x8 outside the slice or in I_PCM counts as coded
        for (b = 0; b < 4; b = b + 1) begin
            cbp_luma_next[2*b]     = (b % 2 == 1) ? !cbp[b ^ 1] : !(left_ok ? left_luma[b ^ 1] : 1'b1);
            cbp_luma_next[2*b + 1] = (b >= 2) ? !cbp[b ^ 2] : !(above_ok ? above_luma[b ^ 2] : 1'b1);
        end

        for (b = 0; b < 27; b = b + 1) begin
            cond_left  = is_intra;
            cond_above = is_intra;
            if (b < 16) begin
                r = {28'd0, raster_of(b[3:0])};
                x = r % 4;
                y = r / 4;
                if (x > 0) begin
                    cond_left = own_flag[{1'b0, raster_of(r[3:0] - 4'd1)}];
                end else if (left_ok) begin
                    cond_left = left_col[y];
                end
                if (y > 0) begin
                    cond_above = own_flag[{1'b0, raster_of(r[3:0] - 4'd4)}];
                end else if (above_ok) begin
                    cond_above = above_row[x];
                end
            end else if (b < 19) begin
                if (left_ok) cond_left = left_dc[b - 16];
                if (above_ok) cond_above = above_dc[b - 16];
            end else begin
                p = (b - 19) / 4;
                x = (b - 19) % 2;
                y = ((b - 19) / 2) % 2;
                if (x > 0) begin
                    cond_left = own_flag[19 + 4*p + 2*y];
                end else if (left_ok) begin
                    cond_left = left_ac[2*p + y];
                end
                if (y > 0) begin
                    cond_above = own_flag[19 + 4*p + x];
                end else if (above_ok) begin
                    cond_above = above_ac[2*p + x];
                end
            end
            inc_next[b] = {cond_above, cond_left};
        end

        for (j = 0; j < 16; j = j + 1) begin
            r = {28'd0, corner_of[j]};
            x = r % 4;
            y = r / 4;
            for (c = 0; c < 2; c = c + 1) begin
                mvd_left  = (x > 0) ? own_amvd[12*(r - 1) + 6*c +: 6] :
                            (left_ok ? left_mvd[12*y + 6*c +: 6] : 6'd0);
                mvd_above = (y > 0) ? own_amvd[12*(r - 4) + 6*c +: 6] :
                            (above_ok ? above_mvd[12*x + 6*c +: 6] : 6'd0);
                mvd_sum   = {1'b0, mvd_left} + {1'b0, mvd_above};
                mvd_inc_next[4*j + 2*c +: 2] = (mvd_sum < 7'd3) ? 2'd0 : ((mvd_sum > 7'd32) ? 2'd2 : 2'd1);
            end
        end
    end

    // The left and above data are gated by availability when they are read, so stale line
    // entries of an earlier slice or frame never reach a term.
    always @(posedge clk) begin
        if (setup) begin
            skip_inc   <= {1'b0, left_ok && left_class != CLASS_SKIP} + {1'b0, above_ok && above_class != CLASS_SKIP};
            type_inc   <= {1'b0, left_ok && left_class != CLASS_I4} + {1'b0, above_ok && above_class != CLASS_I4};
            chroma_inc <= {1'b0, left_ok && left_cmode} + {1'b0, above_ok && above_cmode};
            cbp_luma_inc <= cbp_luma_next;
            cbp_chroma_inc <= {above_ok && above_chroma == 2'd2, left_ok && left_chroma == 2'd2,
                               above_ok && above_chroma != 2'd0, left_ok && left_chroma != 2'd0};
            qpd_inc    <= prev_qpd_reg && !slice_start;
            for (b = 0; b < 27; b = b + 1) begin
                cbf_inc[2*b +: 2] <= inc_next[b];
            end
        end
    end

    // The mvd terms need the own clipped mvd, so they settle a cycle after the others. The
    // first mvd entry comes at least two cycles after the first entry of the macroblock.
    reg setup_late;

    always @(posedge clk) begin
        if (!rst_n) begin
            setup_late <= 1'b0;
        end else begin
            setup_late <= setup;
        end
    end

    always @(posedge clk) begin
        if (setup_late) begin
            mvd_inc <= mvd_inc_next;
        end
    end

endmodule
