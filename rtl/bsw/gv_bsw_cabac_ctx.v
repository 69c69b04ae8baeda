// CABAC context memory and its initialization at a slice start
module gv_bsw_cabac_ctx (
    input  wire        clk,
    input  wire        rst_n,

    input  wire        init_start,
    input  wire [5:0]  init_qp,      // SliceQPY
    input  wire [1:0]  init_table,   // I, then P with cabac_init_idc 0, 1 and 2
    output wire        init_busy,

    input  wire [35:0] rd_ctx,       // four read ports, 9 bits each
    output wire [27:0] rd_state,     // valMPS, pStateIdx of each

    input  wire [3:0]  wr_en,        // four write ports, never on one context together
    input  wire [35:0] wr_ctx,
    input  wire [27:0] wr_state
);

    localparam CONTEXTS = 276;
    localparam GROUP    = 12;
    localparam GROUPS   = 23;

    reg [6:0] state_mem [0:CONTEXTS-1];

    reg       busy_reg;
    reg [4:0] group_reg;
    reg [5:0] qp_reg;
    reg [1:0] table_reg;

    assign init_busy = busy_reg;

    // READ PORTS
    genvar p;
    generate
        for (p = 0; p < 4; p = p + 1) begin : g_read
            wire [8:0] index = rd_ctx[9*p +: 9];
            assign rd_state[7*p +: 7] = (index < CONTEXTS) ? state_mem[index] : 7'd0;
        end
    endgenerate

    // GROUP SEQUENCE
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg  <= 1'b0;
            group_reg <= 5'd0;
        end else if (init_start) begin
            busy_reg  <= 1'b1;
            group_reg <= 5'd0;
        end else if (busy_reg) begin
            if (group_reg == GROUPS - 1) begin
                busy_reg <= 1'b0;
            end
            group_reg <= group_reg + 5'd1;
        end
    end

    always @(posedge clk) begin
        if (init_start) begin
            qp_reg    <= (init_qp > 6'd51) ? 6'd51 : init_qp;
            table_reg <= init_table;
        end
    end

    // STATES OF ONE GROUP
    wire [191:0] mn;

    gv_bsw_cabac_rom u_rom (
        .table_kind (table_reg),
        .group      (group_reg),
        .mn         (mn)
    );

    wire [GROUP*7-1:0] init_state;

    genvar j;
    generate
        for (j = 0; j < GROUP; j = j + 1) begin : g_init
            wire signed [7:0]  m       = mn[16*j+8 +: 8];
            wire signed [7:0]  n       = mn[16*j   +: 8];
            wire signed [14:0] product = m * $signed({1'b0, qp_reg});
            wire signed [14:0] sum     = (product >>> 4) + $signed({{7{n[7]}}, n});
            wire [6:0]         pre     = (sum < 15'sd1)   ? 7'd1 :
                                         (sum > 15'sd126) ? 7'd126 : sum[6:0];
            assign init_state[7*j +: 7] = (pre <= 7'd63) ? {1'b0, 6'd63 - pre[5:0]}
                                                          : {1'b1, pre[5:0]};
        end
    endgenerate

    // MEMORY WRITES
    // The writer never sends a bin while the memory is initialized, so the two write ports never
    // meet on a context.
    genvar c;
    generate
        for (c = 0; c < CONTEXTS; c = c + 1) begin : g_mem
            localparam integer ROW = c / GROUP;

            wire [3:0] hit;
            wire [6:0] written [0:4];

            assign written[0] = 7'd0;
            for (p = 0; p < 4; p = p + 1) begin : g_port
                assign hit[p]       = wr_en[p] && (wr_ctx[9*p +: 9] == c);
                assign written[p+1] = written[p] | ({7{hit[p]}} & wr_state[7*p +: 7]);
            end

            always @(posedge clk) begin
                if (busy_reg && group_reg == ROW[4:0]) begin
                    state_mem[c] <= init_state[7*(c % GROUP) +: 7];
                end else if (|hit) begin
                    state_mem[c] <= written[4];
                end
            end
        end
    endgenerate

endmodule
