// Lambdas of mode decision by QP
module gv_md_qp (
    input  wire [5:0]  qp,
    output reg  [16:0] lambda_mode,     // LAMBDA_MODE_Q4
    output wire [8:0]  lambda_motion    // LAMBDA_MOTION_Q2
);

    // LAMBDA_MODE_Q4
    always @* begin
        case (qp)
            6'd0: lambda_mode = 17'd1;
            6'd1: lambda_mode = 17'd1;
            6'd2: lambda_mode = 17'd1;
            6'd3: lambda_mode = 17'd2;
            6'd4: lambda_mode = 17'd2;
            6'd5: lambda_mode = 17'd3;
            6'd6: lambda_mode = 17'd3;
            6'd7: lambda_mode = 17'd4;
            6'd8: lambda_mode = 17'd5;
            6'd9: lambda_mode = 17'd7;
            6'd10: lambda_mode = 17'd9;
            6'd11: lambda_mode = 17'd11;
            6'd12: lambda_mode = 17'd14;
            6'd13: lambda_mode = 17'd17;
            6'd14: lambda_mode = 17'd22;
            6'd15: lambda_mode = 17'd27;
            6'd16: lambda_mode = 17'd34;
            6'd17: lambda_mode = 17'd43;
            6'd18: lambda_mode = 17'd54;
            6'd19: lambda_mode = 17'd69;
            6'd20: lambda_mode = 17'd86;
            6'd21: lambda_mode = 17'd109;
            6'd22: lambda_mode = 17'd137;
            6'd23: lambda_mode = 17'd173;
            6'd24: lambda_mode = 17'd218;
            6'd25: lambda_mode = 17'd274;
            6'd26: lambda_mode = 17'd345;
            6'd27: lambda_mode = 17'd435;
            6'd28: lambda_mode = 17'd548;
            6'd29: lambda_mode = 17'd691;
            6'd30: lambda_mode = 17'd870;
            6'd31: lambda_mode = 17'd1097;
            6'd32: lambda_mode = 17'd1382;
            6'd33: lambda_mode = 17'd1741;
            6'd34: lambda_mode = 17'd2193;
            6'd35: lambda_mode = 17'd2763;
            6'd36: lambda_mode = 17'd3482;
            6'd37: lambda_mode = 17'd4387;
            6'd38: lambda_mode = 17'd5527;
            6'd39: lambda_mode = 17'd6963;
            6'd40: lambda_mode = 17'd8773;
            6'd41: lambda_mode = 17'd11053;
            6'd42: lambda_mode = 17'd13926;
            6'd43: lambda_mode = 17'd17546;
            6'd44: lambda_mode = 17'd22107;
            6'd45: lambda_mode = 17'd27853;
            6'd46: lambda_mode = 17'd35092;
            6'd47: lambda_mode = 17'd44214;
            6'd48: lambda_mode = 17'd55706;
            6'd49: lambda_mode = 17'd70185;
            6'd50: lambda_mode = 17'd88427;
            6'd51: lambda_mode = 17'd111411;
            default: lambda_mode = 17'd111411;
        endcase
    end

    // LAMBDA_MOTION_Q2, shared with motion search
    /* verilator lint_off PINCONNECTEMPTY */
    gv_me_lambda u_motion (
        .qp            (qp),
        .lambda_motion (lambda_motion),
        .qstep         ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

endmodule
