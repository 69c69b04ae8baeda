// Order of the refinement steps, their step-table entries and the row issue of each entry
module gv_fme_seq #(
    parameter TAGS = 8
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       flush,
    input  wire       clear,
    input  wire       run,
    input  wire [4:0] job_count,

    // preparation
    input  wire       setup_ready,
    output reg  [4:0] step_job,
    output reg        quarter,
    output reg        done,
    output wire       prep_fire,
    output reg  [2:0] prep_tag,            // table entry prepared next
    output reg        parity,

    // issue
    input  wire [4:0] issue_last_row,
    output wire       issue,
    output reg  [2:0] issue_tag,           // table entry being issued
    output reg  [4:0] issue_row,

    // retirement
    input  wire       pick,
    input  wire [2:0] pick_tag,
    output wire       idle
);

    // Steps are prepared in the order half 0, half 1, half 2, quarter 0, half 3, quarter 1 and so
    // on, so the half result of a partition is back before its quarter step is prepared.
    reg [4:0]      index_reg;
    reg [TAGS-1:0] busy_reg;                   // prepared and not yet retired
    reg [TAGS-1:0] ready_reg;                  // prepared and not yet issued
    reg            step_valid;
    wire           prep_skip;

    always @(*) begin
        step_job   = quarter ? index_reg - 5'd2 : index_reg;
        step_valid = quarter ? (index_reg >= 5'd2) : (index_reg < job_count);
        done       = (index_reg == job_count + 5'd2);
    end

    assign prep_fire = run && !done && step_valid && setup_ready && !busy_reg[prep_tag];
    assign prep_skip = run && !done && !step_valid;
    assign issue     = run && ready_reg[issue_tag];
    assign idle      = (busy_reg == {TAGS{1'b0}});

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            index_reg     <= 5'd0;
            quarter   <= 1'b0;
            prep_tag  <= 3'd0;
            issue_tag <= 3'd0;
            issue_row <= 5'd0;
            parity    <= 1'b0;
            busy_reg      <= {TAGS{1'b0}};
            ready_reg     <= {TAGS{1'b0}};
        end else begin
            if (clear) begin
                index_reg     <= 5'd0;
                quarter   <= 1'b0;
                prep_tag  <= 3'd0;
                issue_tag <= 3'd0;
                issue_row <= 5'd0;
                parity    <= 1'b0;
            end
            if (prep_fire || prep_skip) begin
                quarter <= !quarter;
                if (quarter) begin
                    index_reg <= index_reg + 5'd1;
                end
            end
            if (prep_fire) begin
                prep_tag            <= prep_tag + 3'd1;
                busy_reg[prep_tag]  <= 1'b1;
                ready_reg[prep_tag] <= 1'b1;
                if (quarter) begin
                    parity <= !parity;
                end
            end
            if (issue) begin
                issue_row <= issue_row + 5'd1;
                if (issue_row == issue_last_row) begin
                    issue_row            <= 5'd0;
                    issue_tag            <= issue_tag + 3'd1;
                    ready_reg[issue_tag] <= 1'b0;
                end
            end
            if (pick) begin
                busy_reg[pick_tag] <= 1'b0;
            end
        end
    end

endmodule
