// Sub-type choice of the four 8x8 blocks, alone or jointly under the eight-vector limit
module gv_ime_subtype (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              start,
    input  wire              joint,         // level_idc 31 and up
    input  wire [41*17-1:0]  part_cost,
    output reg               done,
    output reg  [7:0]        sub_type       // valid with done and after it
);

    localparam COST_W = 17;
    localparam SUM_W  = 22;
    localparam BUDGET = 8;
    localparam BIG    = {SUM_W{1'b1}};

    // SUB-TYPE COSTS
    reg [SUM_W-1:0] type_cost [0:3][0:3];   // [8x8 block][sub-type]

    reg [SUM_W-1:0] part [0:40];

    integer b;

    always @(*) begin
        for (b = 0; b < 41; b = b + 1) begin
            part[b] = {{(SUM_W-COST_W){1'b0}}, part_cost[b*COST_W +: COST_W]};
        end
        for (b = 0; b < 4; b = b + 1) begin
            type_cost[b][0] = part[5 + b];
            type_cost[b][1] = part[9 + 2*b] + part[10 + 2*b];
            type_cost[b][2] = part[17 + 2*b] + part[18 + 2*b];
            type_cost[b][3] = part[25 + 4*b] + part[26 + 4*b] + part[27 + 4*b] + part[28 + 4*b];
        end
    end

    // BUDGETED SEARCH
    // best_*[v] is the cheapest choice for the blocks after the current one with at most v
    // vectors. Blocks go from the last to the first, and a tie keeps the lower sub-type, so the
    // first 8x8 decides ties ahead of the later ones.
    reg [SUM_W-1:0] best_cost_reg  [0:BUDGET];
    reg             best_valid_reg [0:BUDGET];
    reg [7:0]       best_code_reg  [0:BUDGET];
    reg [SUM_W-1:0] cand_cost_reg  [0:BUDGET][0:3];
    reg             cand_valid_reg [0:BUDGET][0:3];
    reg [7:0]       cand_code_reg  [0:BUDGET][0:3];
    reg [SUM_W-1:0] pick_cost      [0:BUDGET];
    reg             pick_valid     [0:BUDGET];
    reg [7:0]       pick_code      [0:BUDGET];
    reg [1:0]       block_reg;
    reg             phase_reg;
    reg             busy_reg;

    function [3:0] vectors;
        input integer sub;
        input         limit;
        begin
            if (!limit) begin
                vectors = 4'd1;
            end else if (sub == 0) begin
                vectors = 4'd1;
            end else if (sub == 3) begin
                vectors = 4'd4;
            end else begin
                vectors = 4'd2;
            end
        end
    endfunction

    integer v;
    integer t;
    integer rest;
    reg             rest_valid;
    reg [SUM_W-1:0] rest_cost;
    reg [7:0]       rest_code;

    // Candidate sums of the current block
    reg [SUM_W-1:0] sum_cost  [0:BUDGET][0:3];
    reg             sum_valid [0:BUDGET][0:3];
    reg [7:0]       sum_code  [0:BUDGET][0:3];

    always @(*) begin
        for (v = 0; v <= BUDGET; v = v + 1) begin
            for (t = 0; t < 4; t = t + 1) begin
                // both choices of the remaining budget are constants of the unrolled loop
                rest       = v - {28'd0, vectors(t, 1'b1)};
                rest_valid = 1'b0;
                rest_cost  = {SUM_W{1'b0}};
                rest_code  = 8'd0;
                if (joint) begin
                    if (rest >= 0) begin
                        rest_valid = best_valid_reg[rest];
                        rest_cost  = best_cost_reg[rest];
                        rest_code  = best_code_reg[rest];
                    end
                end else if (v >= 1) begin
                    rest_valid = best_valid_reg[v - 1];
                    rest_cost  = best_cost_reg[v - 1];
                    rest_code  = best_code_reg[v - 1];
                end
                sum_cost[v][t]  = BIG;
                sum_valid[v][t] = 1'b0;
                sum_code[v][t]  = 8'd0;
                if (rest_valid) begin
                    sum_cost[v][t]  = type_cost[block_reg][t] + rest_cost;
                    sum_valid[v][t] = 1'b1;
                    sum_code[v][t]  = rest_code | ({6'd0, t[1:0]} << {block_reg, 1'b0});
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            busy_reg  <= 1'b0;
            phase_reg <= 1'b0;
            block_reg <= 2'd3;
            done      <= 1'b0;
        end else begin
            done <= 1'b0;
            if (start) begin
                busy_reg  <= 1'b1;
                phase_reg <= 1'b0;
                block_reg <= 2'd3;
            end else if (busy_reg) begin
                phase_reg <= !phase_reg;
                if (phase_reg) begin
                    block_reg <= block_reg - 2'd1;
                    if (block_reg == 2'd0) begin
                        busy_reg <= 1'b0;
                        done     <= 1'b1;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            for (v = 0; v <= BUDGET; v = v + 1) begin
                best_cost_reg[v]  <= {SUM_W{1'b0}};
                best_valid_reg[v] <= 1'b1;
                best_code_reg[v]  <= 8'd0;
            end
        end else if (busy_reg && !phase_reg) begin
            for (v = 0; v <= BUDGET; v = v + 1) begin
                for (t = 0; t < 4; t = t + 1) begin
                    cand_cost_reg[v][t]  <= sum_cost[v][t];
                    cand_valid_reg[v][t] <= sum_valid[v][t];
                    cand_code_reg[v][t]  <= sum_code[v][t];
                end
            end
        end else if (busy_reg) begin
            for (v = 0; v <= BUDGET; v = v + 1) begin
                best_cost_reg[v]  <= pick_cost[v];
                best_valid_reg[v] <= pick_valid[v];
                best_code_reg[v]  <= pick_code[v];
            end
        end
    end

    // CHEAPEST SUB-TYPE PER BUDGET

    always @(*) begin
        for (v = 0; v <= BUDGET; v = v + 1) begin
            pick_cost[v]  = BIG;
            pick_valid[v] = 1'b0;
            pick_code[v]  = 8'd0;
            for (t = 0; t < 4; t = t + 1) begin
                if (cand_valid_reg[v][t] && (!pick_valid[v] || cand_cost_reg[v][t] < pick_cost[v])) begin
                    pick_cost[v]  = cand_cost_reg[v][t];
                    pick_valid[v] = 1'b1;
                    pick_code[v]  = cand_code_reg[v][t];
                end
            end
        end
    end

    always @(*) begin
        sub_type = best_code_reg[BUDGET];
    end

endmodule
