// Reciprocal-square-root seeds of the noise whitening, written by gen_cm_cond_seed.py.
module cm_cond_seed (
    input  wire [ 5:0] index,
    output reg  [15:0] value
);

  always @(*) begin
    case (index)
      6'd16:   value = 16'd45633;
      6'd17:   value = 16'd44310;
      6'd18:   value = 16'd43096;
      6'd19:   value = 16'd41977;
      6'd20:   value = 16'd40940;
      6'd21:   value = 16'd39977;
      6'd22:   value = 16'd39078;
      6'd23:   value = 16'd38238;
      6'd24:   value = 16'd37449;
      6'd25:   value = 16'd36708;
      6'd26:   value = 16'd36008;
      6'd27:   value = 16'd35347;
      6'd28:   value = 16'd34722;
      6'd29:   value = 16'd34128;
      6'd30:   value = 16'd33564;
      6'd31:   value = 16'd33027;
      6'd32:   value = 16'd32515;
      6'd33:   value = 16'd32026;
      6'd34:   value = 16'd31558;
      6'd35:   value = 16'd31111;
      6'd36:   value = 16'd30682;
      6'd37:   value = 16'd30270;
      6'd38:   value = 16'd29874;
      6'd39:   value = 16'd29494;
      6'd40:   value = 16'd29127;
      6'd41:   value = 16'd28774;
      6'd42:   value = 16'd28434;
      6'd43:   value = 16'd28105;
      6'd44:   value = 16'd27787;
      6'd45:   value = 16'd27480;
      6'd46:   value = 16'd27183;
      6'd47:   value = 16'd26895;
      6'd48:   value = 16'd26617;
      6'd49:   value = 16'd26346;
      6'd50:   value = 16'd26084;
      6'd51:   value = 16'd25830;
      6'd52:   value = 16'd25583;
      6'd53:   value = 16'd25342;
      6'd54:   value = 16'd25109;
      6'd55:   value = 16'd24882;
      6'd56:   value = 16'd24660;
      6'd57:   value = 16'd24445;
      6'd58:   value = 16'd24235;
      6'd59:   value = 16'd24031;
      6'd60:   value = 16'd23831;
      6'd61:   value = 16'd23637;
      6'd62:   value = 16'd23447;
      6'd63:   value = 16'd23262;
      default: value = 16'd0;
    endcase
  end

endmodule
