// Results of an abandoned macroblock, bound into gv_md_code
module gv_md_drop_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       drop,
    input wire       tq_in_valid,
    input wire       dc_go,
    input wire [1:0] rt_in_valid,
    input wire       tq_lvl_valid,
    input wire       tq_rec_valid,
    input wire       tq_dcq_valid,
    input wire [1:0] rt_out_valid,
    input wire       lv_main,
    input wire       rec_main,
    input wire       rt_main,
    input wire [1:0] rt_take,
    input wire       dcq_take,
    input wire       wl_wr_en,
    input wire       i4_lvl_valid,
    input wire       i4_res_valid,
    input wire [3:0] trials_reg,
    input wire       trial_back
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    // RESULTS OUTSTANDING
    reg [6:0] lvl_count;
    reg [6:0] rec_count;
    reg [6:0] dcq_count;
    reg [6:0] rate_count [0:1];

    always @(posedge clk) begin
        if (!rst_n) begin
            lvl_count     <= 7'd0;
            rec_count     <= 7'd0;
            dcq_count     <= 7'd0;
            rate_count[0] <= 7'd0;
            rate_count[1] <= 7'd0;
        end else begin
            lvl_count     <= lvl_count + {6'd0, tq_in_valid} - {6'd0, tq_lvl_valid};
            rec_count     <= rec_count + {6'd0, tq_in_valid} - {6'd0, tq_rec_valid};
            dcq_count     <= dcq_count + {6'd0, dc_go} - {6'd0, tq_dcq_valid};
            rate_count[0] <= rate_count[0] + {6'd0, rt_in_valid[0]} - {6'd0, rt_out_valid[0]};
            rate_count[1] <= rate_count[1] + {6'd0, rt_in_valid[1]} - {6'd0, rt_out_valid[1]};
        end
    end

    wire outstanding = (lvl_count != 7'd0) || (rec_count != 7'd0) || (dcq_count != 7'd0) ||
                       (rate_count[0] != 7'd0) || (rate_count[1] != 7'd0);

    // ABANDONED MACROBLOCK
    // Every block in the transform and rate units during the drop belongs to the abandoned macroblock. None
    // of its results is written, and the drop lasts until the last of them has returned.
    a_drop_issue:  assert property (drop |-> !tq_in_valid && !dc_go);
    a_drop_levels: assert property (drop |-> !lv_main && !i4_lvl_valid);
    a_drop_rec:    assert property (drop |-> !rec_main && !i4_res_valid);
    a_drop_rate:   assert property (drop |-> !rt_main && rt_take == 2'b00);
    a_drop_dc:     assert property (drop |-> !dcq_take && !wl_wr_en);
    a_drop_ends:   assert property ($fell(drop) |-> !outstanding);

    // The counts see every return
    a_count_levels: assert property (tq_lvl_valid |-> lvl_count != 7'd0);
    a_count_rec:    assert property (tq_rec_valid |-> rec_count != 7'd0);
    a_count_dc:     assert property (tq_dcq_valid |-> dcq_count != 7'd0);
    a_count_lane0:  assert property (rt_out_valid[0] |-> rate_count[0] != 7'd0);
    a_count_lane1:  assert property (rt_out_valid[1] |-> rate_count[1] != 7'd0);
    a_count_trials: assert property (trial_back |-> trials_reg != 4'd0);

endmodule

bind gv_md_code gv_md_drop_chk u_gv_md_drop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .drop         (drop),
    .tq_in_valid  (tq_in_valid),
    .dc_go        (dc_go),
    .rt_in_valid  (rt_in_valid),
    .tq_lvl_valid (tq_lvl_valid),
    .tq_rec_valid (tq_rec_valid),
    .tq_dcq_valid (tq_dcq_valid),
    .rt_out_valid (rt_out_valid),
    .lv_main      (lv_main),
    .rec_main     (rec_main),
    .rt_main      (rt_main),
    .rt_take      (rt_take),
    .dcq_take     (dcq_take),
    .wl_wr_en     (wl_wr_en),
    .i4_lvl_valid (i4_lvl_valid),
    .i4_res_valid (i4_res_valid),
    .trials_reg   (trials_reg),
    .trial_back   (trial_back)
);
