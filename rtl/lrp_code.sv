module lrp_code
  import lrp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init_done,
    input  code_cfg_t                    i_cfg,
    input  logic                         i_req_valid,
    input  logic      [       TAG_W-1:0] i_req_tag,
    output logic                         o_req_ready,
    output logic                         o_rsp_valid,
    output logic      [       TAG_W-1:0] o_rsp_tag,
    output logic      [CODE_DELAY_W-1:0] o_rsp_delay
);

  localparam int unsigned CODE_W = TAG_W;

  if (CODE_W != 8 || CODE_SEED_W != CODE_W || CODE_DELAY_W != CODE_W - 1 || CODE_LATENCY != 4)
  begin : g_bad_param
    $error("lrp_code: the tables and the pipeline are built for 8-bit tags and four stages");
  end

  function automatic logic [0:0] code_perm_1(input logic [0:0] index);
    case (index)
      // begin table 1, written by rtl/gen/lrp_code_table.py
      1'd0: code_perm_1 = 1'd0;
      1'd1: code_perm_1 = 1'd1;
      // end table 1
    endcase
  endfunction

  function automatic logic [1:0] code_perm_2(input logic [1:0] index);
    case (index)
      // begin table 2, written by rtl/gen/lrp_code_table.py
      2'd0: code_perm_2 = 2'd0;
      2'd1: code_perm_2 = 2'd1;
      2'd2: code_perm_2 = 2'd2;
      2'd3: code_perm_2 = 2'd3;
      // end table 2
    endcase
  endfunction

  function automatic logic [2:0] code_perm_3(input logic [2:0] index);
    case (index)
      // begin table 3, written by rtl/gen/lrp_code_table.py
      3'd0: code_perm_3 = 3'd0;
      3'd1: code_perm_3 = 3'd1;
      3'd2: code_perm_3 = 3'd2;
      3'd3: code_perm_3 = 3'd4;
      3'd4: code_perm_3 = 3'd3;
      3'd5: code_perm_3 = 3'd6;
      3'd6: code_perm_3 = 3'd7;
      3'd7: code_perm_3 = 3'd5;
      // end table 3
    endcase
  endfunction

  function automatic logic [3:0] code_perm_4(input logic [3:0] index);
    case (index)
      // begin table 4, written by rtl/gen/lrp_code_table.py
      4'd0:  code_perm_4 = 4'd0;
      4'd1:  code_perm_4 = 4'd1;
      4'd2:  code_perm_4 = 4'd2;
      4'd3:  code_perm_4 = 4'd4;
      4'd4:  code_perm_4 = 4'd8;
      4'd5:  code_perm_4 = 4'd3;
      4'd6:  code_perm_4 = 4'd6;
      4'd7:  code_perm_4 = 4'd12;
      4'd8:  code_perm_4 = 4'd11;
      4'd9:  code_perm_4 = 4'd5;
      4'd10: code_perm_4 = 4'd10;
      4'd11: code_perm_4 = 4'd7;
      4'd12: code_perm_4 = 4'd14;
      4'd13: code_perm_4 = 4'd15;
      4'd14: code_perm_4 = 4'd13;
      4'd15: code_perm_4 = 4'd9;
      // end table 4
    endcase
  endfunction

  function automatic logic [4:0] code_perm_5(input logic [4:0] index);
    case (index)
      // begin table 5, written by rtl/gen/lrp_code_table.py
      5'd0:  code_perm_5 = 5'd0;
      5'd1:  code_perm_5 = 5'd1;
      5'd2:  code_perm_5 = 5'd2;
      5'd3:  code_perm_5 = 5'd4;
      5'd4:  code_perm_5 = 5'd8;
      5'd5:  code_perm_5 = 5'd16;
      5'd6:  code_perm_5 = 5'd5;
      5'd7:  code_perm_5 = 5'd10;
      5'd8:  code_perm_5 = 5'd20;
      5'd9:  code_perm_5 = 5'd13;
      5'd10: code_perm_5 = 5'd26;
      5'd11: code_perm_5 = 5'd17;
      5'd12: code_perm_5 = 5'd7;
      5'd13: code_perm_5 = 5'd14;
      5'd14: code_perm_5 = 5'd28;
      5'd15: code_perm_5 = 5'd29;
      5'd16: code_perm_5 = 5'd31;
      5'd17: code_perm_5 = 5'd27;
      5'd18: code_perm_5 = 5'd19;
      5'd19: code_perm_5 = 5'd3;
      5'd20: code_perm_5 = 5'd6;
      5'd21: code_perm_5 = 5'd12;
      5'd22: code_perm_5 = 5'd24;
      5'd23: code_perm_5 = 5'd21;
      5'd24: code_perm_5 = 5'd15;
      5'd25: code_perm_5 = 5'd30;
      5'd26: code_perm_5 = 5'd25;
      5'd27: code_perm_5 = 5'd23;
      5'd28: code_perm_5 = 5'd11;
      5'd29: code_perm_5 = 5'd22;
      5'd30: code_perm_5 = 5'd9;
      5'd31: code_perm_5 = 5'd18;
      // end table 5
    endcase
  endfunction

  function automatic logic [5:0] code_perm_6(input logic [5:0] index);
    case (index)
      // begin table 6, written by rtl/gen/lrp_code_table.py
      6'd0:  code_perm_6 = 6'd0;
      6'd1:  code_perm_6 = 6'd1;
      6'd2:  code_perm_6 = 6'd2;
      6'd3:  code_perm_6 = 6'd4;
      6'd4:  code_perm_6 = 6'd8;
      6'd5:  code_perm_6 = 6'd16;
      6'd6:  code_perm_6 = 6'd32;
      6'd7:  code_perm_6 = 6'd3;
      6'd8:  code_perm_6 = 6'd6;
      6'd9:  code_perm_6 = 6'd12;
      6'd10: code_perm_6 = 6'd24;
      6'd11: code_perm_6 = 6'd48;
      6'd12: code_perm_6 = 6'd35;
      6'd13: code_perm_6 = 6'd5;
      6'd14: code_perm_6 = 6'd10;
      6'd15: code_perm_6 = 6'd20;
      6'd16: code_perm_6 = 6'd40;
      6'd17: code_perm_6 = 6'd19;
      6'd18: code_perm_6 = 6'd38;
      6'd19: code_perm_6 = 6'd15;
      6'd20: code_perm_6 = 6'd30;
      6'd21: code_perm_6 = 6'd60;
      6'd22: code_perm_6 = 6'd59;
      6'd23: code_perm_6 = 6'd53;
      6'd24: code_perm_6 = 6'd41;
      6'd25: code_perm_6 = 6'd17;
      6'd26: code_perm_6 = 6'd34;
      6'd27: code_perm_6 = 6'd7;
      6'd28: code_perm_6 = 6'd14;
      6'd29: code_perm_6 = 6'd28;
      6'd30: code_perm_6 = 6'd56;
      6'd31: code_perm_6 = 6'd51;
      6'd32: code_perm_6 = 6'd37;
      6'd33: code_perm_6 = 6'd9;
      6'd34: code_perm_6 = 6'd18;
      6'd35: code_perm_6 = 6'd36;
      6'd36: code_perm_6 = 6'd11;
      6'd37: code_perm_6 = 6'd22;
      6'd38: code_perm_6 = 6'd44;
      6'd39: code_perm_6 = 6'd27;
      6'd40: code_perm_6 = 6'd54;
      6'd41: code_perm_6 = 6'd47;
      6'd42: code_perm_6 = 6'd29;
      6'd43: code_perm_6 = 6'd58;
      6'd44: code_perm_6 = 6'd55;
      6'd45: code_perm_6 = 6'd45;
      6'd46: code_perm_6 = 6'd25;
      6'd47: code_perm_6 = 6'd50;
      6'd48: code_perm_6 = 6'd39;
      6'd49: code_perm_6 = 6'd13;
      6'd50: code_perm_6 = 6'd26;
      6'd51: code_perm_6 = 6'd52;
      6'd52: code_perm_6 = 6'd43;
      6'd53: code_perm_6 = 6'd21;
      6'd54: code_perm_6 = 6'd42;
      6'd55: code_perm_6 = 6'd23;
      6'd56: code_perm_6 = 6'd46;
      6'd57: code_perm_6 = 6'd31;
      6'd58: code_perm_6 = 6'd62;
      6'd59: code_perm_6 = 6'd63;
      6'd60: code_perm_6 = 6'd61;
      6'd61: code_perm_6 = 6'd57;
      6'd62: code_perm_6 = 6'd49;
      6'd63: code_perm_6 = 6'd33;
      // end table 6
    endcase
  endfunction

  function automatic logic [6:0] code_perm_7(input logic [6:0] index);
    case (index)
      // begin table 7, written by rtl/gen/lrp_code_table.py
      7'd0:   code_perm_7 = 7'd0;
      7'd1:   code_perm_7 = 7'd1;
      7'd2:   code_perm_7 = 7'd2;
      7'd3:   code_perm_7 = 7'd4;
      7'd4:   code_perm_7 = 7'd8;
      7'd5:   code_perm_7 = 7'd16;
      7'd6:   code_perm_7 = 7'd32;
      7'd7:   code_perm_7 = 7'd64;
      7'd8:   code_perm_7 = 7'd3;
      7'd9:   code_perm_7 = 7'd6;
      7'd10:  code_perm_7 = 7'd12;
      7'd11:  code_perm_7 = 7'd24;
      7'd12:  code_perm_7 = 7'd48;
      7'd13:  code_perm_7 = 7'd96;
      7'd14:  code_perm_7 = 7'd67;
      7'd15:  code_perm_7 = 7'd5;
      7'd16:  code_perm_7 = 7'd10;
      7'd17:  code_perm_7 = 7'd20;
      7'd18:  code_perm_7 = 7'd40;
      7'd19:  code_perm_7 = 7'd80;
      7'd20:  code_perm_7 = 7'd35;
      7'd21:  code_perm_7 = 7'd70;
      7'd22:  code_perm_7 = 7'd15;
      7'd23:  code_perm_7 = 7'd30;
      7'd24:  code_perm_7 = 7'd60;
      7'd25:  code_perm_7 = 7'd120;
      7'd26:  code_perm_7 = 7'd115;
      7'd27:  code_perm_7 = 7'd101;
      7'd28:  code_perm_7 = 7'd73;
      7'd29:  code_perm_7 = 7'd17;
      7'd30:  code_perm_7 = 7'd34;
      7'd31:  code_perm_7 = 7'd68;
      7'd32:  code_perm_7 = 7'd11;
      7'd33:  code_perm_7 = 7'd22;
      7'd34:  code_perm_7 = 7'd44;
      7'd35:  code_perm_7 = 7'd88;
      7'd36:  code_perm_7 = 7'd51;
      7'd37:  code_perm_7 = 7'd102;
      7'd38:  code_perm_7 = 7'd79;
      7'd39:  code_perm_7 = 7'd29;
      7'd40:  code_perm_7 = 7'd58;
      7'd41:  code_perm_7 = 7'd116;
      7'd42:  code_perm_7 = 7'd107;
      7'd43:  code_perm_7 = 7'd85;
      7'd44:  code_perm_7 = 7'd41;
      7'd45:  code_perm_7 = 7'd82;
      7'd46:  code_perm_7 = 7'd39;
      7'd47:  code_perm_7 = 7'd78;
      7'd48:  code_perm_7 = 7'd31;
      7'd49:  code_perm_7 = 7'd62;
      7'd50:  code_perm_7 = 7'd124;
      7'd51:  code_perm_7 = 7'd123;
      7'd52:  code_perm_7 = 7'd117;
      7'd53:  code_perm_7 = 7'd105;
      7'd54:  code_perm_7 = 7'd81;
      7'd55:  code_perm_7 = 7'd33;
      7'd56:  code_perm_7 = 7'd66;
      7'd57:  code_perm_7 = 7'd7;
      7'd58:  code_perm_7 = 7'd14;
      7'd59:  code_perm_7 = 7'd28;
      7'd60:  code_perm_7 = 7'd56;
      7'd61:  code_perm_7 = 7'd112;
      7'd62:  code_perm_7 = 7'd99;
      7'd63:  code_perm_7 = 7'd69;
      7'd64:  code_perm_7 = 7'd9;
      7'd65:  code_perm_7 = 7'd18;
      7'd66:  code_perm_7 = 7'd36;
      7'd67:  code_perm_7 = 7'd72;
      7'd68:  code_perm_7 = 7'd19;
      7'd69:  code_perm_7 = 7'd38;
      7'd70:  code_perm_7 = 7'd76;
      7'd71:  code_perm_7 = 7'd27;
      7'd72:  code_perm_7 = 7'd54;
      7'd73:  code_perm_7 = 7'd108;
      7'd74:  code_perm_7 = 7'd91;
      7'd75:  code_perm_7 = 7'd53;
      7'd76:  code_perm_7 = 7'd106;
      7'd77:  code_perm_7 = 7'd87;
      7'd78:  code_perm_7 = 7'd45;
      7'd79:  code_perm_7 = 7'd90;
      7'd80:  code_perm_7 = 7'd55;
      7'd81:  code_perm_7 = 7'd110;
      7'd82:  code_perm_7 = 7'd95;
      7'd83:  code_perm_7 = 7'd61;
      7'd84:  code_perm_7 = 7'd122;
      7'd85:  code_perm_7 = 7'd119;
      7'd86:  code_perm_7 = 7'd109;
      7'd87:  code_perm_7 = 7'd89;
      7'd88:  code_perm_7 = 7'd49;
      7'd89:  code_perm_7 = 7'd98;
      7'd90:  code_perm_7 = 7'd71;
      7'd91:  code_perm_7 = 7'd13;
      7'd92:  code_perm_7 = 7'd26;
      7'd93:  code_perm_7 = 7'd52;
      7'd94:  code_perm_7 = 7'd104;
      7'd95:  code_perm_7 = 7'd83;
      7'd96:  code_perm_7 = 7'd37;
      7'd97:  code_perm_7 = 7'd74;
      7'd98:  code_perm_7 = 7'd23;
      7'd99:  code_perm_7 = 7'd46;
      7'd100: code_perm_7 = 7'd92;
      7'd101: code_perm_7 = 7'd59;
      7'd102: code_perm_7 = 7'd118;
      7'd103: code_perm_7 = 7'd111;
      7'd104: code_perm_7 = 7'd93;
      7'd105: code_perm_7 = 7'd57;
      7'd106: code_perm_7 = 7'd114;
      7'd107: code_perm_7 = 7'd103;
      7'd108: code_perm_7 = 7'd77;
      7'd109: code_perm_7 = 7'd25;
      7'd110: code_perm_7 = 7'd50;
      7'd111: code_perm_7 = 7'd100;
      7'd112: code_perm_7 = 7'd75;
      7'd113: code_perm_7 = 7'd21;
      7'd114: code_perm_7 = 7'd42;
      7'd115: code_perm_7 = 7'd84;
      7'd116: code_perm_7 = 7'd43;
      7'd117: code_perm_7 = 7'd86;
      7'd118: code_perm_7 = 7'd47;
      7'd119: code_perm_7 = 7'd94;
      7'd120: code_perm_7 = 7'd63;
      7'd121: code_perm_7 = 7'd126;
      7'd122: code_perm_7 = 7'd127;
      7'd123: code_perm_7 = 7'd125;
      7'd124: code_perm_7 = 7'd121;
      7'd125: code_perm_7 = 7'd113;
      7'd126: code_perm_7 = 7'd97;
      7'd127: code_perm_7 = 7'd65;
      // end table 7
    endcase
  endfunction

  function automatic logic [7:0] code_perm_8(input logic [7:0] index);
    case (index)
      // begin table 8, written by rtl/gen/lrp_code_table.py
      8'd0:   code_perm_8 = 8'd0;
      8'd1:   code_perm_8 = 8'd1;
      8'd2:   code_perm_8 = 8'd2;
      8'd3:   code_perm_8 = 8'd4;
      8'd4:   code_perm_8 = 8'd8;
      8'd5:   code_perm_8 = 8'd16;
      8'd6:   code_perm_8 = 8'd32;
      8'd7:   code_perm_8 = 8'd64;
      8'd8:   code_perm_8 = 8'd128;
      8'd9:   code_perm_8 = 8'd29;
      8'd10:  code_perm_8 = 8'd58;
      8'd11:  code_perm_8 = 8'd116;
      8'd12:  code_perm_8 = 8'd232;
      8'd13:  code_perm_8 = 8'd205;
      8'd14:  code_perm_8 = 8'd135;
      8'd15:  code_perm_8 = 8'd19;
      8'd16:  code_perm_8 = 8'd38;
      8'd17:  code_perm_8 = 8'd76;
      8'd18:  code_perm_8 = 8'd152;
      8'd19:  code_perm_8 = 8'd45;
      8'd20:  code_perm_8 = 8'd90;
      8'd21:  code_perm_8 = 8'd180;
      8'd22:  code_perm_8 = 8'd117;
      8'd23:  code_perm_8 = 8'd234;
      8'd24:  code_perm_8 = 8'd201;
      8'd25:  code_perm_8 = 8'd143;
      8'd26:  code_perm_8 = 8'd3;
      8'd27:  code_perm_8 = 8'd6;
      8'd28:  code_perm_8 = 8'd12;
      8'd29:  code_perm_8 = 8'd24;
      8'd30:  code_perm_8 = 8'd48;
      8'd31:  code_perm_8 = 8'd96;
      8'd32:  code_perm_8 = 8'd192;
      8'd33:  code_perm_8 = 8'd157;
      8'd34:  code_perm_8 = 8'd39;
      8'd35:  code_perm_8 = 8'd78;
      8'd36:  code_perm_8 = 8'd156;
      8'd37:  code_perm_8 = 8'd37;
      8'd38:  code_perm_8 = 8'd74;
      8'd39:  code_perm_8 = 8'd148;
      8'd40:  code_perm_8 = 8'd53;
      8'd41:  code_perm_8 = 8'd106;
      8'd42:  code_perm_8 = 8'd212;
      8'd43:  code_perm_8 = 8'd181;
      8'd44:  code_perm_8 = 8'd119;
      8'd45:  code_perm_8 = 8'd238;
      8'd46:  code_perm_8 = 8'd193;
      8'd47:  code_perm_8 = 8'd159;
      8'd48:  code_perm_8 = 8'd35;
      8'd49:  code_perm_8 = 8'd70;
      8'd50:  code_perm_8 = 8'd140;
      8'd51:  code_perm_8 = 8'd5;
      8'd52:  code_perm_8 = 8'd10;
      8'd53:  code_perm_8 = 8'd20;
      8'd54:  code_perm_8 = 8'd40;
      8'd55:  code_perm_8 = 8'd80;
      8'd56:  code_perm_8 = 8'd160;
      8'd57:  code_perm_8 = 8'd93;
      8'd58:  code_perm_8 = 8'd186;
      8'd59:  code_perm_8 = 8'd105;
      8'd60:  code_perm_8 = 8'd210;
      8'd61:  code_perm_8 = 8'd185;
      8'd62:  code_perm_8 = 8'd111;
      8'd63:  code_perm_8 = 8'd222;
      8'd64:  code_perm_8 = 8'd161;
      8'd65:  code_perm_8 = 8'd95;
      8'd66:  code_perm_8 = 8'd190;
      8'd67:  code_perm_8 = 8'd97;
      8'd68:  code_perm_8 = 8'd194;
      8'd69:  code_perm_8 = 8'd153;
      8'd70:  code_perm_8 = 8'd47;
      8'd71:  code_perm_8 = 8'd94;
      8'd72:  code_perm_8 = 8'd188;
      8'd73:  code_perm_8 = 8'd101;
      8'd74:  code_perm_8 = 8'd202;
      8'd75:  code_perm_8 = 8'd137;
      8'd76:  code_perm_8 = 8'd15;
      8'd77:  code_perm_8 = 8'd30;
      8'd78:  code_perm_8 = 8'd60;
      8'd79:  code_perm_8 = 8'd120;
      8'd80:  code_perm_8 = 8'd240;
      8'd81:  code_perm_8 = 8'd253;
      8'd82:  code_perm_8 = 8'd231;
      8'd83:  code_perm_8 = 8'd211;
      8'd84:  code_perm_8 = 8'd187;
      8'd85:  code_perm_8 = 8'd107;
      8'd86:  code_perm_8 = 8'd214;
      8'd87:  code_perm_8 = 8'd177;
      8'd88:  code_perm_8 = 8'd127;
      8'd89:  code_perm_8 = 8'd254;
      8'd90:  code_perm_8 = 8'd225;
      8'd91:  code_perm_8 = 8'd223;
      8'd92:  code_perm_8 = 8'd163;
      8'd93:  code_perm_8 = 8'd91;
      8'd94:  code_perm_8 = 8'd182;
      8'd95:  code_perm_8 = 8'd113;
      8'd96:  code_perm_8 = 8'd226;
      8'd97:  code_perm_8 = 8'd217;
      8'd98:  code_perm_8 = 8'd175;
      8'd99:  code_perm_8 = 8'd67;
      8'd100: code_perm_8 = 8'd134;
      8'd101: code_perm_8 = 8'd17;
      8'd102: code_perm_8 = 8'd34;
      8'd103: code_perm_8 = 8'd68;
      8'd104: code_perm_8 = 8'd136;
      8'd105: code_perm_8 = 8'd13;
      8'd106: code_perm_8 = 8'd26;
      8'd107: code_perm_8 = 8'd52;
      8'd108: code_perm_8 = 8'd104;
      8'd109: code_perm_8 = 8'd208;
      8'd110: code_perm_8 = 8'd189;
      8'd111: code_perm_8 = 8'd103;
      8'd112: code_perm_8 = 8'd206;
      8'd113: code_perm_8 = 8'd129;
      8'd114: code_perm_8 = 8'd31;
      8'd115: code_perm_8 = 8'd62;
      8'd116: code_perm_8 = 8'd124;
      8'd117: code_perm_8 = 8'd248;
      8'd118: code_perm_8 = 8'd237;
      8'd119: code_perm_8 = 8'd199;
      8'd120: code_perm_8 = 8'd147;
      8'd121: code_perm_8 = 8'd59;
      8'd122: code_perm_8 = 8'd118;
      8'd123: code_perm_8 = 8'd236;
      8'd124: code_perm_8 = 8'd197;
      8'd125: code_perm_8 = 8'd151;
      8'd126: code_perm_8 = 8'd51;
      8'd127: code_perm_8 = 8'd102;
      8'd128: code_perm_8 = 8'd204;
      8'd129: code_perm_8 = 8'd133;
      8'd130: code_perm_8 = 8'd23;
      8'd131: code_perm_8 = 8'd46;
      8'd132: code_perm_8 = 8'd92;
      8'd133: code_perm_8 = 8'd184;
      8'd134: code_perm_8 = 8'd109;
      8'd135: code_perm_8 = 8'd218;
      8'd136: code_perm_8 = 8'd169;
      8'd137: code_perm_8 = 8'd79;
      8'd138: code_perm_8 = 8'd158;
      8'd139: code_perm_8 = 8'd33;
      8'd140: code_perm_8 = 8'd66;
      8'd141: code_perm_8 = 8'd132;
      8'd142: code_perm_8 = 8'd21;
      8'd143: code_perm_8 = 8'd42;
      8'd144: code_perm_8 = 8'd84;
      8'd145: code_perm_8 = 8'd168;
      8'd146: code_perm_8 = 8'd77;
      8'd147: code_perm_8 = 8'd154;
      8'd148: code_perm_8 = 8'd41;
      8'd149: code_perm_8 = 8'd82;
      8'd150: code_perm_8 = 8'd164;
      8'd151: code_perm_8 = 8'd85;
      8'd152: code_perm_8 = 8'd170;
      8'd153: code_perm_8 = 8'd73;
      8'd154: code_perm_8 = 8'd146;
      8'd155: code_perm_8 = 8'd57;
      8'd156: code_perm_8 = 8'd114;
      8'd157: code_perm_8 = 8'd228;
      8'd158: code_perm_8 = 8'd213;
      8'd159: code_perm_8 = 8'd183;
      8'd160: code_perm_8 = 8'd115;
      8'd161: code_perm_8 = 8'd230;
      8'd162: code_perm_8 = 8'd209;
      8'd163: code_perm_8 = 8'd191;
      8'd164: code_perm_8 = 8'd99;
      8'd165: code_perm_8 = 8'd198;
      8'd166: code_perm_8 = 8'd145;
      8'd167: code_perm_8 = 8'd63;
      8'd168: code_perm_8 = 8'd126;
      8'd169: code_perm_8 = 8'd252;
      8'd170: code_perm_8 = 8'd229;
      8'd171: code_perm_8 = 8'd215;
      8'd172: code_perm_8 = 8'd179;
      8'd173: code_perm_8 = 8'd123;
      8'd174: code_perm_8 = 8'd246;
      8'd175: code_perm_8 = 8'd241;
      8'd176: code_perm_8 = 8'd255;
      8'd177: code_perm_8 = 8'd227;
      8'd178: code_perm_8 = 8'd219;
      8'd179: code_perm_8 = 8'd171;
      8'd180: code_perm_8 = 8'd75;
      8'd181: code_perm_8 = 8'd150;
      8'd182: code_perm_8 = 8'd49;
      8'd183: code_perm_8 = 8'd98;
      8'd184: code_perm_8 = 8'd196;
      8'd185: code_perm_8 = 8'd149;
      8'd186: code_perm_8 = 8'd55;
      8'd187: code_perm_8 = 8'd110;
      8'd188: code_perm_8 = 8'd220;
      8'd189: code_perm_8 = 8'd165;
      8'd190: code_perm_8 = 8'd87;
      8'd191: code_perm_8 = 8'd174;
      8'd192: code_perm_8 = 8'd65;
      8'd193: code_perm_8 = 8'd130;
      8'd194: code_perm_8 = 8'd25;
      8'd195: code_perm_8 = 8'd50;
      8'd196: code_perm_8 = 8'd100;
      8'd197: code_perm_8 = 8'd200;
      8'd198: code_perm_8 = 8'd141;
      8'd199: code_perm_8 = 8'd7;
      8'd200: code_perm_8 = 8'd14;
      8'd201: code_perm_8 = 8'd28;
      8'd202: code_perm_8 = 8'd56;
      8'd203: code_perm_8 = 8'd112;
      8'd204: code_perm_8 = 8'd224;
      8'd205: code_perm_8 = 8'd221;
      8'd206: code_perm_8 = 8'd167;
      8'd207: code_perm_8 = 8'd83;
      8'd208: code_perm_8 = 8'd166;
      8'd209: code_perm_8 = 8'd81;
      8'd210: code_perm_8 = 8'd162;
      8'd211: code_perm_8 = 8'd89;
      8'd212: code_perm_8 = 8'd178;
      8'd213: code_perm_8 = 8'd121;
      8'd214: code_perm_8 = 8'd242;
      8'd215: code_perm_8 = 8'd249;
      8'd216: code_perm_8 = 8'd239;
      8'd217: code_perm_8 = 8'd195;
      8'd218: code_perm_8 = 8'd155;
      8'd219: code_perm_8 = 8'd43;
      8'd220: code_perm_8 = 8'd86;
      8'd221: code_perm_8 = 8'd172;
      8'd222: code_perm_8 = 8'd69;
      8'd223: code_perm_8 = 8'd138;
      8'd224: code_perm_8 = 8'd9;
      8'd225: code_perm_8 = 8'd18;
      8'd226: code_perm_8 = 8'd36;
      8'd227: code_perm_8 = 8'd72;
      8'd228: code_perm_8 = 8'd144;
      8'd229: code_perm_8 = 8'd61;
      8'd230: code_perm_8 = 8'd122;
      8'd231: code_perm_8 = 8'd244;
      8'd232: code_perm_8 = 8'd245;
      8'd233: code_perm_8 = 8'd247;
      8'd234: code_perm_8 = 8'd243;
      8'd235: code_perm_8 = 8'd251;
      8'd236: code_perm_8 = 8'd235;
      8'd237: code_perm_8 = 8'd203;
      8'd238: code_perm_8 = 8'd139;
      8'd239: code_perm_8 = 8'd11;
      8'd240: code_perm_8 = 8'd22;
      8'd241: code_perm_8 = 8'd44;
      8'd242: code_perm_8 = 8'd88;
      8'd243: code_perm_8 = 8'd176;
      8'd244: code_perm_8 = 8'd125;
      8'd245: code_perm_8 = 8'd250;
      8'd246: code_perm_8 = 8'd233;
      8'd247: code_perm_8 = 8'd207;
      8'd248: code_perm_8 = 8'd131;
      8'd249: code_perm_8 = 8'd27;
      8'd250: code_perm_8 = 8'd54;
      8'd251: code_perm_8 = 8'd108;
      8'd252: code_perm_8 = 8'd216;
      8'd253: code_perm_8 = 8'd173;
      8'd254: code_perm_8 = 8'd71;
      8'd255: code_perm_8 = 8'd142;
      // end table 8
    endcase
  endfunction

  // π_n of the low SPAN bits of index
  function automatic logic [CODE_DELAY_W-1:0] span_perm(input logic [CODE_SPAN_W-1:0] span,
                                                        input logic [CODE_DELAY_W-1:0] index);
    case (span)
      CODE_SPAN_W'(1): span_perm = CODE_DELAY_W'(code_perm_1(index[0:0]));
      CODE_SPAN_W'(2): span_perm = CODE_DELAY_W'(code_perm_2(index[1:0]));
      CODE_SPAN_W'(3): span_perm = CODE_DELAY_W'(code_perm_3(index[2:0]));
      CODE_SPAN_W'(4): span_perm = CODE_DELAY_W'(code_perm_4(index[3:0]));
      CODE_SPAN_W'(5): span_perm = CODE_DELAY_W'(code_perm_5(index[4:0]));
      CODE_SPAN_W'(6): span_perm = CODE_DELAY_W'(code_perm_6(index[5:0]));
      CODE_SPAN_W'(7): span_perm = code_perm_7(index[6:0]);
      default: span_perm = '0;
    endcase
  endfunction

  // ready
  logic ready_r;
  logic take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= i_init_done;
    end
  end

  assign o_req_ready = ready_r;
  assign take = i_req_valid && ready_r;

  // valid pipeline
  logic [CODE_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CODE_LATENCY-2:0], take};
    end
  end

  // request, with a copy of tag and span for the epoch shift alone to keep the fanout of the
  // tag bits low in front of the tables
  logic      [     CODE_W-1:0] req_tag_r;
  code_cfg_t                   req_cfg_r;
  (* keep *)logic [     CODE_W-1:0] epoch_tag_r;
  (* keep *)logic [CODE_SPAN_W-1:0] epoch_span_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      req_tag_r    <= i_req_tag;
      req_cfg_r    <= i_cfg;
      epoch_tag_r  <= i_req_tag;
      epoch_span_r <= i_cfg.span;
    end
  end

  // epoch and low bits through their tables
  logic      [      CODE_W-1:0] epoch;
  logic      [      CODE_W-1:0] epoch_code_r;
  logic      [CODE_DELAY_W-1:0] low_code_r;
  logic      [      CODE_W-1:0] split_tag_r;
  code_cfg_t                    split_cfg_r;

  assign epoch = epoch_tag_r >> epoch_span_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      epoch_code_r <= code_perm_8(epoch);
      low_code_r   <= span_perm(req_cfg_r.span, CODE_DELAY_W'(req_tag_r));
      split_tag_r  <= req_tag_r;
      split_cfg_r  <= req_cfg_r;
    end
  end

  // seeded word
  logic [      CODE_W-1:0] word_r;
  logic [CODE_DELAY_W-1:0] word_low_code_r;
  logic [      CODE_W-1:0] word_tag_r;
  logic [ CODE_SPAN_W-1:0] word_span_r;
  logic                    word_enable_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      word_r          <= code_perm_8(epoch_code_r ^ split_cfg_r.seed);
      word_low_code_r <= low_code_r;
      word_tag_r      <= split_tag_r;
      word_span_r     <= split_cfg_r.span;
      word_enable_r   <= split_cfg_r.enable;
    end
  end

  // answer
  // The answer registers are reset and load only with an answer, so the port
  // never shows the unknown contents of the inner stages after reset.
  localparam int unsigned SHIFT_W = $clog2(CODE_W + 1);

  logic [     SHIFT_W-1:0] shift;
  logic [CODE_DELAY_W-1:0] word_low;
  logic [CODE_DELAY_W-1:0] word_high;
  logic [CODE_DELAY_W-1:0] mixed_code;
  logic [CODE_DELAY_W-1:0] delay;
  logic [CODE_DELAY_W-1:0] rsp_delay_r;
  logic [      CODE_W-1:0] rsp_tag_r;

  // span_perm reads only the low SPAN bits, so word_low needs no mask
  assign shift = SHIFT_W'(CODE_W) - SHIFT_W'(word_span_r);
  assign word_low = CODE_DELAY_W'(word_r);
  assign word_high = CODE_DELAY_W'(word_r >> shift);
  assign mixed_code = span_perm(word_span_r, word_low_code_r ^ word_low);
  assign delay = word_enable_r ? mixed_code ^ word_high : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_tag_r   <= '0;
      rsp_delay_r <= '0;
    end else if (valid_r[2]) begin
      rsp_tag_r   <= word_tag_r;
      rsp_delay_r <= delay;
    end
  end

  assign o_rsp_valid = valid_r[CODE_LATENCY-1];
  assign o_rsp_tag   = rsp_tag_r;
  assign o_rsp_delay = rsp_delay_r;

`ifndef SYNTHESIS
  a_req_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_req_valid));

  a_req_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) take |-> !$isunknown(
      {i_req_tag, i_cfg}
  ));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) i_rst_n === 1'b0 |=> o_req_ready === 1'b0);

  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_req_ready |-> $past(
      i_init_done
  ));

  // The disable condition reads the reset after the clock edge, so a take in the cycle of a one-cycle
  // reset is checked although the port is closed then. The answer is due only for a take out of
  // reset, and none may come while a reset lies between request and answer.
  logic [CODE_LATENCY-1:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= {out_of_reset_r[CODE_LATENCY-2:0], i_rst_n === 1'b1};
  end

  a_answer_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && take |-> ##CODE_LATENCY o_rsp_valid && o_rsp_tag == $past(
      i_req_tag, CODE_LATENCY
  ));

  a_answer_has_request :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_rsp_valid |-> out_of_reset_r == '1 && $past(
      take, CODE_LATENCY
  ));

  a_answer_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_rsp_valid |-> !$isunknown(
      {o_rsp_tag, o_rsp_delay}
  ));

  // span and enable of each request in flight
  logic [CODE_LATENCY-1:0][CODE_SPAN_W-1:0] asked_span_r;
  logic [CODE_LATENCY-1:0]                  asked_enable_r;

  always_ff @(posedge i_clk) begin
    asked_span_r   <= {asked_span_r[CODE_LATENCY-2:0], i_cfg.span};
    asked_enable_r <= {asked_enable_r[CODE_LATENCY-2:0], i_cfg.enable};
  end

  a_delay_in_span :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_rsp_valid |-> (CODE_W'(o_rsp_delay) >> asked_span_r[CODE_LATENCY-1]) == '0);

  a_delay_zero_when_off :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_rsp_valid && !asked_enable_r[CODE_LATENCY-1] |-> o_rsp_delay == '0);
`endif

endmodule
