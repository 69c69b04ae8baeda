// Motion lambda and quantizer step of a QP, from the constant tables of the encoder decisions
module gv_me_lambda (
    input  wire [5:0]  qp,
    output reg  [8:0]  lambda_motion,   // LAMBDA_MOTION_Q2
    output reg  [11:0] qstep            // QSTEP_Q4
);

    always @(*) begin
        case (qp)
            6'd0: lambda_motion = 9'd1;
            6'd1: lambda_motion = 9'd1;
            6'd2: lambda_motion = 9'd1;
            6'd3: lambda_motion = 9'd1;
            6'd4: lambda_motion = 9'd1;
            6'd5: lambda_motion = 9'd2;
            6'd6: lambda_motion = 9'd2;
            6'd7: lambda_motion = 9'd2;
            6'd8: lambda_motion = 9'd2;
            6'd9: lambda_motion = 9'd3;
            6'd10: lambda_motion = 9'd3;
            6'd11: lambda_motion = 9'd3;
            6'd12: lambda_motion = 9'd4;
            6'd13: lambda_motion = 9'd4;
            6'd14: lambda_motion = 9'd5;
            6'd15: lambda_motion = 9'd5;
            6'd16: lambda_motion = 9'd6;
            6'd17: lambda_motion = 9'd7;
            6'd18: lambda_motion = 9'd7;
            6'd19: lambda_motion = 9'd8;
            6'd20: lambda_motion = 9'd9;
            6'd21: lambda_motion = 9'd10;
            6'd22: lambda_motion = 9'd12;
            6'd23: lambda_motion = 9'd13;
            6'd24: lambda_motion = 9'd15;
            6'd25: lambda_motion = 9'd17;
            6'd26: lambda_motion = 9'd19;
            6'd27: lambda_motion = 9'd21;
            6'd28: lambda_motion = 9'd23;
            6'd29: lambda_motion = 9'd26;
            6'd30: lambda_motion = 9'd30;
            6'd31: lambda_motion = 9'd33;
            6'd32: lambda_motion = 9'd37;
            6'd33: lambda_motion = 9'd42;
            6'd34: lambda_motion = 9'd47;
            6'd35: lambda_motion = 9'd53;
            6'd36: lambda_motion = 9'd59;
            6'd37: lambda_motion = 9'd66;
            6'd38: lambda_motion = 9'd74;
            6'd39: lambda_motion = 9'd83;
            6'd40: lambda_motion = 9'd94;
            6'd41: lambda_motion = 9'd105;
            6'd42: lambda_motion = 9'd118;
            6'd43: lambda_motion = 9'd132;
            6'd44: lambda_motion = 9'd149;
            6'd45: lambda_motion = 9'd167;
            6'd46: lambda_motion = 9'd187;
            6'd47: lambda_motion = 9'd210;
            6'd48: lambda_motion = 9'd236;
            6'd49: lambda_motion = 9'd265;
            6'd50: lambda_motion = 9'd297;
            6'd51: lambda_motion = 9'd334;
            default: lambda_motion = 9'd334;
        endcase
    end

    always @(*) begin
        case (qp)
            6'd0: qstep = 12'd10;
            6'd1: qstep = 12'd11;
            6'd2: qstep = 12'd13;
            6'd3: qstep = 12'd14;
            6'd4: qstep = 12'd16;
            6'd5: qstep = 12'd18;
            6'd6: qstep = 12'd20;
            6'd7: qstep = 12'd22;
            6'd8: qstep = 12'd25;
            6'd9: qstep = 12'd28;
            6'd10: qstep = 12'd32;
            6'd11: qstep = 12'd36;
            6'd12: qstep = 12'd40;
            6'd13: qstep = 12'd45;
            6'd14: qstep = 12'd50;
            6'd15: qstep = 12'd57;
            6'd16: qstep = 12'd63;
            6'd17: qstep = 12'd71;
            6'd18: qstep = 12'd80;
            6'd19: qstep = 12'd90;
            6'd20: qstep = 12'd101;
            6'd21: qstep = 12'd113;
            6'd22: qstep = 12'd127;
            6'd23: qstep = 12'd143;
            6'd24: qstep = 12'd160;
            6'd25: qstep = 12'd180;
            6'd26: qstep = 12'd202;
            6'd27: qstep = 12'd226;
            6'd28: qstep = 12'd254;
            6'd29: qstep = 12'd285;
            6'd30: qstep = 12'd320;
            6'd31: qstep = 12'd359;
            6'd32: qstep = 12'd403;
            6'd33: qstep = 12'd453;
            6'd34: qstep = 12'd508;
            6'd35: qstep = 12'd570;
            6'd36: qstep = 12'd640;
            6'd37: qstep = 12'd718;
            6'd38: qstep = 12'd806;
            6'd39: qstep = 12'd905;
            6'd40: qstep = 12'd1016;
            6'd41: qstep = 12'd1140;
            6'd42: qstep = 12'd1280;
            6'd43: qstep = 12'd1437;
            6'd44: qstep = 12'd1613;
            6'd45: qstep = 12'd1810;
            6'd46: qstep = 12'd2032;
            6'd47: qstep = 12'd2281;
            6'd48: qstep = 12'd2560;
            6'd49: qstep = 12'd2874;
            6'd50: qstep = 12'd3225;
            6'd51: qstep = 12'd3620;
            default: qstep = 12'd3620;
        endcase
    end

endmodule
