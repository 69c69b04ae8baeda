// Whole-frame plan of each slot, set up once after its frame start
`include "gv_defs.vh"

module gv_rc_plan (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,

    // FRAME START
    input  wire                                frame_start,
    input  wire [`GV_SLOT_W-1:0]               frame_slot,
    input  wire                                frame_use,       // row profile used
    input  wire [30:0]                         frame_rt,        // sum of the profile's rows

    // PLAN PER SLOT
    output wire [`GV_NUM_SLOTS-1:0]            slot_ready,
    output wire [`GV_NUM_SLOTS-1:0]            slot_use,
    output wire [`GV_NUM_SLOTS*31-1:0]         slot_rt,
    output wire [`GV_NUM_SLOTS*46-1:0]         slot_total,      // P_N
    output wire [`GV_NUM_SLOTS*10-1:0]         slot_total_log,  // L(P_N)
    output wire [`GV_NUM_SLOTS*10-1:0]         slot_share_log,  // L(U_N)
    output wire [`GV_NUM_SLOTS*10-1:0]         slot_target_log  // L(T')
);

    localparam NSL   = `GV_NUM_SLOTS;
    localparam MBN_W = `GV_MBN_W;

    // STATES
    localparam [1:0] P_IDLE = 2'd0;
    localparam [1:0] P_MUL  = 2'd1;
    localparam [1:0] P_LOG  = 2'd2;

    integer k;

    // SLOT STATE
    reg [NSL-1:0]   ready_reg;
    reg [NSL-1:0]   pend_reg;
    reg [NSL-1:0]   use_reg;
    reg [30:0]      rt_reg         [0:NSL-1];
    reg [45:0]      total_reg      [0:NSL-1];
    reg [9:0]       total_log_reg  [0:NSL-1];
    reg [9:0]       share_log_reg  [0:NSL-1];
    reg [9:0]       target_log_reg [0:NSL-1];

    // SET-UP SEQUENCE
    reg [1:0]            state_reg;
    reg [`GV_SLOT_W-1:0] job_slot_reg;
    reg [3:0]            step_reg;
    reg [44:0]           mcand_reg;     // RT << step
    reg [MBN_W-1:0]      mplier_reg;    // N >> step
    reg [44:0]           product_reg;   // N * RT

    // lowest pending slot
    reg                  pick_found;
    reg [`GV_SLOT_W-1:0] pick_slot;

    always @(*) begin
        pick_found = 1'b0;
        pick_slot  = {`GV_SLOT_W{1'b0}};
        for (k = NSL - 1; k >= 0; k = k - 1) begin
            if (pend_reg[k]) begin
                pick_found = 1'b1;
                pick_slot  = k[`GV_SLOT_W-1:0];
            end
        end
    end

    wire [MBN_W-1:0] job_n      = desc_flat[job_slot_reg*`GV_D_W + `GV_D_NMB_LSB +: MBN_W];
    wire [23:0]      job_target = desc_flat[job_slot_reg*`GV_D_W + `GV_D_TARGET_LSB +: 24];
    wire [45:0]      job_total  = use_reg[job_slot_reg] ? {product_reg, 1'b0} : {{(46-MBN_W){1'b0}}, job_n};
    wire [9:0]       job_total_log;
    wire [9:0]       job_target_log;

    // P_N is 2 U_N with the profile, and L(2x) = L(x) + 16, so U_N needs no logarithm of its own
    wire [9:0]       job_share_log  = use_reg[job_slot_reg] ? job_total_log - 10'd16 : job_total_log;

    gv_rc_log2 #(.WIDTH(46)) u_total_log (
        .value (job_total),
        .log2  (job_total_log)
    );

    gv_rc_log2 #(.WIDTH(24)) u_target_log (
        .value (job_target),
        .log2  (job_target_log)
    );

    // A frame start or a kill of the slot in hand drops the job, and a frame start queues it again
    wire cancel = slot_kill[job_slot_reg] || (frame_start && (frame_slot == job_slot_reg));

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg    <= P_IDLE;
            job_slot_reg <= {`GV_SLOT_W{1'b0}};
            step_reg     <= 4'd0;
            ready_reg    <= {NSL{1'b0}};
            pend_reg     <= {NSL{1'b0}};
            use_reg      <= {NSL{1'b0}};
        end else begin
            case (state_reg)
                P_IDLE: begin
                    if (pick_found && !(frame_start && (frame_slot == pick_slot))) begin
                        job_slot_reg         <= pick_slot;
                        pend_reg[pick_slot]  <= 1'b0;
                        step_reg             <= 4'd0;
                        state_reg            <= P_MUL;
                    end
                end

                P_MUL: begin
                    step_reg <= step_reg + 4'd1;
                    if (cancel) begin
                        state_reg <= P_IDLE;
                    end else if (step_reg == MBN_W - 1) begin
                        state_reg <= P_LOG;
                    end
                end

                default: begin
                    if (!cancel) begin
                        ready_reg[job_slot_reg] <= 1'b1;
                    end
                    state_reg <= P_IDLE;
                end
            endcase

            if (frame_start) begin
                pend_reg[frame_slot]  <= 1'b1;
                ready_reg[frame_slot] <= 1'b0;
                use_reg[frame_slot]   <= frame_use;
            end

            for (k = 0; k < NSL; k = k + 1) begin
                if (slot_kill[k]) begin
                    pend_reg[k]  <= 1'b0;
                    ready_reg[k] <= 1'b0;
                end
            end
        end
    end

    // N * RT by shift and add, one bit of N a cycle
    always @(posedge clk) begin
        if (state_reg == P_IDLE) begin
            mcand_reg   <= {14'd0, rt_reg[pick_slot]};
            mplier_reg  <= desc_flat[pick_slot*`GV_D_W + `GV_D_NMB_LSB +: MBN_W];
            product_reg <= 45'd0;
        end else if (state_reg == P_MUL) begin
            mcand_reg  <= mcand_reg << 1;
            mplier_reg <= mplier_reg >> 1;
            if (mplier_reg[0]) begin
                product_reg <= product_reg + mcand_reg;
            end
        end

        if (state_reg == P_LOG) begin
            total_reg[job_slot_reg]      <= job_total;
            total_log_reg[job_slot_reg]  <= job_total_log;
            share_log_reg[job_slot_reg]  <= job_share_log;
            target_log_reg[job_slot_reg] <= job_target_log;
        end

        if (frame_start) begin
            rt_reg[frame_slot] <= frame_rt;
        end
    end

    // OUTPUTS
    genvar g;
    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_out
            assign slot_rt[g*31 +: 31]         = rt_reg[g];
            assign slot_total[g*46 +: 46]      = total_reg[g];
            assign slot_total_log[g*10 +: 10]  = total_log_reg[g];
            assign slot_share_log[g*10 +: 10]  = share_log_reg[g];
            assign slot_target_log[g*10 +: 10] = target_log_reg[g];
        end
    endgenerate

    assign slot_ready = ready_reg;
    assign slot_use   = use_reg;

endmodule
