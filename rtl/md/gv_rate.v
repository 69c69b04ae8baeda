// Exact CAVLC bit count of residual blocks, one block a cycle per lane
module gv_rate #(
    parameter LANES = 1,
    parameter TAG_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,

    // BLOCKS
    input  wire [LANES-1:0]          in_valid,
    input  wire [LANES*TAG_W-1:0]    in_tag,
    input  wire [LANES*2-1:0]        in_kind,     // 0 sixteen coefficients, 1 AC (scan 1..15), 2 chroma DC (scan 0..3)
    input  wire [LANES*6-1:0]        in_nc,       // signed, ignored for chroma DC
    input  wire [LANES*16*16-1:0]    in_levels,   // scan order

    // BIT COUNTS
    output wire [LANES-1:0]          out_valid,
    output wire [LANES*TAG_W-1:0]    out_tag,
    output wire [LANES*10-1:0]       out_bits,
    output wire [LANES*5-1:0]        out_total_coeff,
    output wire [LANES-1:0]          out_uncodable // a level needs level_prefix above 15
);

    genvar lane;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            gv_cavlc_len #(
                .TAG_W (TAG_W)
            ) u_len (
                .clk             (clk),
                .rst_n           (rst_n),
                .in_valid        (in_valid[lane]),
                .in_tag          (in_tag[lane*TAG_W +: TAG_W]),
                .in_kind         (in_kind[lane*2 +: 2]),
                .in_nc           (in_nc[lane*6 +: 6]),
                .in_levels       (in_levels[lane*256 +: 256]),
                .out_valid       (out_valid[lane]),
                .out_tag         (out_tag[lane*TAG_W +: TAG_W]),
                .out_bits        (out_bits[lane*10 +: 10]),
                .out_total_coeff (out_total_coeff[lane*5 +: 5]),
                .out_uncodable   (out_uncodable[lane])
            );
        end
    endgenerate

endmodule
