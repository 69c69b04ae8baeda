`timescale 1ns / 1ps

module tb_tables;

    // DEVICES UNDER TEST
    reg  [5:0]  qp;
    reg  [5:0]  index_b;
    reg  [4:0]  cqp_offset;
    wire [8:0]  me_lambda_motion;
    wire [11:0] me_qstep;
    wire [16:0] md_lambda_mode;
    wire [8:0]  md_lambda_motion;
    wire [7:0]  alpha;
    wire [4:0]  beta;
    wire [4:0]  tc0_bs1;
    wire [4:0]  tc0_bs2;
    wire [4:0]  tc0_bs3;
    wire [5:0]  qpc;

    gv_me_lambda u_me_lambda (
        .qp            (qp),
        .lambda_motion (me_lambda_motion),
        .qstep         (me_qstep)
    );

    gv_md_qp u_md_qp (
        .qp            (qp),
        .lambda_mode   (md_lambda_mode),
        .lambda_motion (md_lambda_motion)
    );

    gv_dbf_tab u_dbf_tab (
        .index_a (qp),
        .index_b (index_b),
        .alpha   (alpha),
        .beta    (beta),
        .tc0_bs1 (tc0_bs1),
        .tc0_bs2 (tc0_bs2),
        .tc0_bs3 (tc0_bs3)
    );

    gv_dbf_cqp u_dbf_cqp (
        .qp     (qp),
        .offset (cqp_offset),
        .qpc    (qpc)
    );

    // EXPECTED VALUES
    // Lambdas from their formulas in the algorithm note, QSTEP_Q4 from its listing there, and the
    // deblocking tables from ITU-T H.264 Tables 8-15, 8-16 and 8-17.
    int errors = 0;
    int checks = 0;

    function automatic int round_away(real value);
        return (value < 0.0) ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
    endfunction

    function automatic int lambda_mode_q4(int q);
        int value = round_away(16.0 * 0.85 * (2.0 ** ((q - 12) / 3.0)));
        return (value < 1) ? 1 : value;
    endfunction

    function automatic int lambda_motion_q2(int q);
        int value = round_away(4.0 * $sqrt(0.85 * (2.0 ** ((q - 12) / 3.0))));
        return (value < 1) ? 1 : value;
    endfunction

    int qstep_q4 [52] = '{10, 11, 13, 14, 16, 18, 20, 22, 25, 28, 32, 36, 40, 45, 50, 57, 63, 71, 80, 90, 101,
                          113, 127, 143, 160, 180, 202, 226, 254, 285, 320, 359, 403, 453, 508, 570, 640, 718,
                          806, 905, 1016, 1140, 1280, 1437, 1613, 1810, 2032, 2281, 2560, 2874, 3225, 3620};
    int alpha_t [52] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, 4, 5, 6, 7, 8, 9, 10, 12, 13, 15, 17,
                         20, 22, 25, 28, 32, 36, 40, 45, 50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182,
                         203, 226, 255, 255};
    int beta_t [52] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 6, 6, 7, 7,
                        8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18};
    int tc0_1 [52] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1,
                       1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 4, 4, 4, 5, 6, 6, 7, 8, 9, 10, 11, 13};
    int tc0_2 [52] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1,
                       1, 2, 2, 2, 2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 8, 8, 10, 11, 12, 13, 15, 17};
    int tc0_3 [52] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2,
                       2, 3, 3, 3, 4, 4, 4, 5, 6, 6, 7, 8, 9, 10, 11, 13, 14, 16, 18, 20, 23, 25};
    int qpc_high [22] = '{29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

    task automatic expect_value(string name, int got, int expected);
        checks++;
        if (got != expected) begin
            errors++;
            $error("tb_tables: %s at QP %0d is %0d, expected %0d", name, qp, got, expected);
        end
    endtask

    // SWEEP OF EVERY QP AND INDEX
    initial begin
        qp = 6'd0;
        index_b = 6'd0;
        cqp_offset = 5'd0;
        for (int q = 0; q < 52; q++) begin
            qp = q[5:0];
            index_b = 6'(51 - q);
            #1;
            expect_value("IME LAMBDA_MOTION_Q2", me_lambda_motion, lambda_motion_q2(q));
            expect_value("QSTEP_Q4", me_qstep, qstep_q4[q]);
            expect_value("MD LAMBDA_MODE_Q4", md_lambda_mode, lambda_mode_q4(q));
            expect_value("MD LAMBDA_MOTION_Q2", md_lambda_motion, lambda_motion_q2(q));
            expect_value("alpha", alpha, alpha_t[q]);
            expect_value("beta of index 51 - QP", beta, beta_t[51 - q]);
            expect_value("tc0 bS 1", tc0_bs1, tc0_1[q]);
            expect_value("tc0 bS 2", tc0_bs2, tc0_2[q]);
            expect_value("tc0 bS 3", tc0_bs3, tc0_3[q]);
            for (int offset = -12; offset <= 12; offset++) begin
                int index;
                index = q + offset;
                index = (index < 0) ? 0 : (index > 51) ? 51 : index;
                cqp_offset = offset[4:0];
                #1;
                expect_value($sformatf("QPc with offset %0d", offset), qpc, (index < 30) ? index : qpc_high[index - 30]);
            end
        end
        if (errors == 0 && checks == 52 * 34) $display("PASS tb_tables (%0d checks)", checks);
        else $display("FAIL tb_tables: %0d errors in %0d checks", errors, checks);
        $finish;
    end

endmodule
