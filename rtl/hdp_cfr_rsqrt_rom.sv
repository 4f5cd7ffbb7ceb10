// Seed ROM of the CFR reciprocal square root, written by scripts/gen_rsqrt_rom.py.
module hdp_cfr_rsqrt_rom (
    input  logic [ 7:0] index,
    output logic [17:0] seed_a,  // 1.5 y0, one = 2^16
    output logic [17:0] seed_b   // 0.5 y0^3, one = 2^16
);

  always_comb begin
    case (index)
      8'd64: begin
        seed_a = 18'd195844;
        seed_b = 18'd259102;
      end
      8'd65: begin
        seed_a = 18'd194344;
        seed_b = 18'd253191;
      end
      8'd66: begin
        seed_a = 18'd192877;
        seed_b = 18'd247501;
      end
      8'd67: begin
        seed_a = 18'd191443;
        seed_b = 18'd242022;
      end
      8'd68: begin
        seed_a = 18'd190040;
        seed_b = 18'd236741;
      end
      8'd69: begin
        seed_a = 18'd188668;
        seed_b = 18'd231650;
      end
      8'd70: begin
        seed_a = 18'd187325;
        seed_b = 18'd226739;
      end
      8'd71: begin
        seed_a = 18'd186011;
        seed_b = 18'd221999;
      end
      8'd72: begin
        seed_a = 18'd184724;
        seed_b = 18'd217422;
      end
      8'd73: begin
        seed_a = 18'd183463;
        seed_b = 18'd213000;
      end
      8'd74: begin
        seed_a = 18'd182227;
        seed_b = 18'd208725;
      end
      8'd75: begin
        seed_a = 18'd181016;
        seed_b = 18'd204592;
      end
      8'd76: begin
        seed_a = 18'd179829;
        seed_b = 18'd200594;
      end
      8'd77: begin
        seed_a = 18'd178665;
        seed_b = 18'd196724;
      end
      8'd78: begin
        seed_a = 18'd177524;
        seed_b = 18'd192977;
      end
      8'd79: begin
        seed_a = 18'd176404;
        seed_b = 18'd189347;
      end
      8'd80: begin
        seed_a = 18'd175305;
        seed_b = 18'd185830;
      end
      8'd81: begin
        seed_a = 18'd174226;
        seed_b = 18'd182420;
      end
      8'd82: begin
        seed_a = 18'd173167;
        seed_b = 18'd179114;
      end
      8'd83: begin
        seed_a = 18'd172127;
        seed_b = 18'd175906;
      end
      8'd84: begin
        seed_a = 18'd171105;
        seed_b = 18'd172792;
      end
      8'd85: begin
        seed_a = 18'd170101;
        seed_b = 18'd169770;
      end
      8'd86: begin
        seed_a = 18'd169115;
        seed_b = 18'd166834;
      end
      8'd87: begin
        seed_a = 18'd168146;
        seed_b = 18'd163983;
      end
      8'd88: begin
        seed_a = 18'd167194;
        seed_b = 18'd161211;
      end
      8'd89: begin
        seed_a = 18'd166257;
        seed_b = 18'd158517;
      end
      8'd90: begin
        seed_a = 18'd165336;
        seed_b = 18'd155897;
      end
      8'd91: begin
        seed_a = 18'd164430;
        seed_b = 18'd153348;
      end
      8'd92: begin
        seed_a = 18'd163539;
        seed_b = 18'd150868;
      end
      8'd93: begin
        seed_a = 18'd162662;
        seed_b = 18'd148454;
      end
      8'd94: begin
        seed_a = 18'd161799;
        seed_b = 18'd146104;
      end
      8'd95: begin
        seed_a = 18'd160949;
        seed_b = 18'd143815;
      end
      8'd96: begin
        seed_a = 18'd160113;
        seed_b = 18'd141586;
      end
      8'd97: begin
        seed_a = 18'd159290;
        seed_b = 18'd139413;
      end
      8'd98: begin
        seed_a = 18'd158479;
        seed_b = 18'd137295;
      end
      8'd99: begin
        seed_a = 18'd157681;
        seed_b = 18'd135231;
      end
      8'd100: begin
        seed_a = 18'd156895;
        seed_b = 18'd133217;
      end
      8'd101: begin
        seed_a = 18'd156120;
        seed_b = 18'd131253;
      end
      8'd102: begin
        seed_a = 18'd155356;
        seed_b = 18'd129337;
      end
      8'd103: begin
        seed_a = 18'd154604;
        seed_b = 18'd127467;
      end
      8'd104: begin
        seed_a = 18'd153863;
        seed_b = 18'd125642;
      end
      8'd105: begin
        seed_a = 18'd153132;
        seed_b = 18'd123860;
      end
      8'd106: begin
        seed_a = 18'd152411;
        seed_b = 18'd122120;
      end
      8'd107: begin
        seed_a = 18'd151700;
        seed_b = 18'd120420;
      end
      8'd108: begin
        seed_a = 18'd151000;
        seed_b = 18'd118759;
      end
      8'd109: begin
        seed_a = 18'd150309;
        seed_b = 18'd117136;
      end
      8'd110: begin
        seed_a = 18'd149627;
        seed_b = 18'd115549;
      end
      8'd111: begin
        seed_a = 18'd148955;
        seed_b = 18'd113998;
      end
      8'd112: begin
        seed_a = 18'd148291;
        seed_b = 18'd112481;
      end
      8'd113: begin
        seed_a = 18'd147636;
        seed_b = 18'd110998;
      end
      8'd114: begin
        seed_a = 18'd146990;
        seed_b = 18'd109547;
      end
      8'd115: begin
        seed_a = 18'd146353;
        seed_b = 18'd108128;
      end
      8'd116: begin
        seed_a = 18'd145723;
        seed_b = 18'd106738;
      end
      8'd117: begin
        seed_a = 18'd145102;
        seed_b = 18'd105379;
      end
      8'd118: begin
        seed_a = 18'd144488;
        seed_b = 18'd104048;
      end
      8'd119: begin
        seed_a = 18'd143882;
        seed_b = 18'd102744;
      end
      8'd120: begin
        seed_a = 18'd143284;
        seed_b = 18'd101468;
      end
      8'd121: begin
        seed_a = 18'd142693;
        seed_b = 18'd100218;
      end
      8'd122: begin
        seed_a = 18'd142110;
        seed_b = 18'd98993;
      end
      8'd123: begin
        seed_a = 18'd141533;
        seed_b = 18'd97793;
      end
      8'd124: begin
        seed_a = 18'd140963;
        seed_b = 18'd96618;
      end
      8'd125: begin
        seed_a = 18'd140401;
        seed_b = 18'd95465;
      end
      8'd126: begin
        seed_a = 18'd139845;
        seed_b = 18'd94335;
      end
      8'd127: begin
        seed_a = 18'd139295;
        seed_b = 18'd93228;
      end
      8'd128: begin
        seed_a = 18'd138752;
        seed_b = 18'd92141;
      end
      8'd129: begin
        seed_a = 18'd138215;
        seed_b = 18'd91076;
      end
      8'd130: begin
        seed_a = 18'd137685;
        seed_b = 18'd90031;
      end
      8'd131: begin
        seed_a = 18'd137160;
        seed_b = 18'd89006;
      end
      8'd132: begin
        seed_a = 18'd136642;
        seed_b = 18'd88001;
      end
      8'd133: begin
        seed_a = 18'd136129;
        seed_b = 18'd87014;
      end
      8'd134: begin
        seed_a = 18'd135622;
        seed_b = 18'd86045;
      end
      8'd135: begin
        seed_a = 18'd135121;
        seed_b = 18'd85094;
      end
      8'd136: begin
        seed_a = 18'd134625;
        seed_b = 18'd84161;
      end
      8'd137: begin
        seed_a = 18'd134134;
        seed_b = 18'd83245;
      end
      8'd138: begin
        seed_a = 18'd133649;
        seed_b = 18'd82345;
      end
      8'd139: begin
        seed_a = 18'd133169;
        seed_b = 18'd81461;
      end
      8'd140: begin
        seed_a = 18'd132695;
        seed_b = 18'd80593;
      end
      8'd141: begin
        seed_a = 18'd132225;
        seed_b = 18'd79740;
      end
      8'd142: begin
        seed_a = 18'd131760;
        seed_b = 18'd78902;
      end
      8'd143: begin
        seed_a = 18'd131300;
        seed_b = 18'd78079;
      end
      8'd144: begin
        seed_a = 18'd130845;
        seed_b = 18'd77270;
      end
      8'd145: begin
        seed_a = 18'd130395;
        seed_b = 18'd76474;
      end
      8'd146: begin
        seed_a = 18'd129949;
        seed_b = 18'd75693;
      end
      8'd147: begin
        seed_a = 18'd129508;
        seed_b = 18'd74924;
      end
      8'd148: begin
        seed_a = 18'd129071;
        seed_b = 18'd74169;
      end
      8'd149: begin
        seed_a = 18'd128638;
        seed_b = 18'd73426;
      end
      8'd150: begin
        seed_a = 18'd128210;
        seed_b = 18'd72695;
      end
      8'd151: begin
        seed_a = 18'd127786;
        seed_b = 18'd71977;
      end
      8'd152: begin
        seed_a = 18'd127367;
        seed_b = 18'd71270;
      end
      8'd153: begin
        seed_a = 18'd126951;
        seed_b = 18'd70574;
      end
      8'd154: begin
        seed_a = 18'd126540;
        seed_b = 18'd69890;
      end
      8'd155: begin
        seed_a = 18'd126132;
        seed_b = 18'd69217;
      end
      8'd156: begin
        seed_a = 18'd125729;
        seed_b = 18'd68555;
      end
      8'd157: begin
        seed_a = 18'd125329;
        seed_b = 18'd67903;
      end
      8'd158: begin
        seed_a = 18'd124933;
        seed_b = 18'd67261;
      end
      8'd159: begin
        seed_a = 18'd124541;
        seed_b = 18'd66630;
      end
      8'd160: begin
        seed_a = 18'd124152;
        seed_b = 18'd66008;
      end
      8'd161: begin
        seed_a = 18'd123767;
        seed_b = 18'd65396;
      end
      8'd162: begin
        seed_a = 18'd123386;
        seed_b = 18'd64793;
      end
      8'd163: begin
        seed_a = 18'd123008;
        seed_b = 18'd64200;
      end
      8'd164: begin
        seed_a = 18'd122633;
        seed_b = 18'd63615;
      end
      8'd165: begin
        seed_a = 18'd122262;
        seed_b = 18'd63040;
      end
      8'd166: begin
        seed_a = 18'd121894;
        seed_b = 18'd62472;
      end
      8'd167: begin
        seed_a = 18'd121530;
        seed_b = 18'd61914;
      end
      8'd168: begin
        seed_a = 18'd121169;
        seed_b = 18'd61363;
      end
      8'd169: begin
        seed_a = 18'd120811;
        seed_b = 18'd60821;
      end
      8'd170: begin
        seed_a = 18'd120456;
        seed_b = 18'd60287;
      end
      8'd171: begin
        seed_a = 18'd120104;
        seed_b = 18'd59760;
      end
      8'd172: begin
        seed_a = 18'd119756;
        seed_b = 18'd59242;
      end
      8'd173: begin
        seed_a = 18'd119410;
        seed_b = 18'd58730;
      end
      8'd174: begin
        seed_a = 18'd119068;
        seed_b = 18'd58226;
      end
      8'd175: begin
        seed_a = 18'd118728;
        seed_b = 18'd57729;
      end
      8'd176: begin
        seed_a = 18'd118391;
        seed_b = 18'd57239;
      end
      8'd177: begin
        seed_a = 18'd118057;
        seed_b = 18'd56756;
      end
      8'd178: begin
        seed_a = 18'd117726;
        seed_b = 18'd56280;
      end
      8'd179: begin
        seed_a = 18'd117398;
        seed_b = 18'd55810;
      end
      8'd180: begin
        seed_a = 18'd117072;
        seed_b = 18'd55347;
      end
      8'd181: begin
        seed_a = 18'd116749;
        seed_b = 18'd54890;
      end
      8'd182: begin
        seed_a = 18'd116429;
        seed_b = 18'd54440;
      end
      8'd183: begin
        seed_a = 18'd116111;
        seed_b = 18'd53995;
      end
      8'd184: begin
        seed_a = 18'd115796;
        seed_b = 18'd53557;
      end
      8'd185: begin
        seed_a = 18'd115483;
        seed_b = 18'd53124;
      end
      8'd186: begin
        seed_a = 18'd115173;
        seed_b = 18'd52698;
      end
      8'd187: begin
        seed_a = 18'd114866;
        seed_b = 18'd52277;
      end
      8'd188: begin
        seed_a = 18'd114561;
        seed_b = 18'd51861;
      end
      8'd189: begin
        seed_a = 18'd114258;
        seed_b = 18'd51451;
      end
      8'd190: begin
        seed_a = 18'd113958;
        seed_b = 18'd51047;
      end
      8'd191: begin
        seed_a = 18'd113660;
        seed_b = 18'd50647;
      end
      8'd192: begin
        seed_a = 18'd113364;
        seed_b = 18'd50253;
      end
      8'd193: begin
        seed_a = 18'd113071;
        seed_b = 18'd49864;
      end
      8'd194: begin
        seed_a = 18'd112780;
        seed_b = 18'd49480;
      end
      8'd195: begin
        seed_a = 18'd112491;
        seed_b = 18'd49101;
      end
      8'd196: begin
        seed_a = 18'd112204;
        seed_b = 18'd48727;
      end
      8'd197: begin
        seed_a = 18'd111920;
        seed_b = 18'd48357;
      end
      8'd198: begin
        seed_a = 18'd111638;
        seed_b = 18'd47992;
      end
      8'd199: begin
        seed_a = 18'd111358;
        seed_b = 18'd47632;
      end
      8'd200: begin
        seed_a = 18'd111080;
        seed_b = 18'd47276;
      end
      8'd201: begin
        seed_a = 18'd110804;
        seed_b = 18'd46924;
      end
      8'd202: begin
        seed_a = 18'd110530;
        seed_b = 18'd46577;
      end
      8'd203: begin
        seed_a = 18'd110258;
        seed_b = 18'd46234;
      end
      8'd204: begin
        seed_a = 18'd109988;
        seed_b = 18'd45895;
      end
      8'd205: begin
        seed_a = 18'd109720;
        seed_b = 18'd45561;
      end
      8'd206: begin
        seed_a = 18'd109454;
        seed_b = 18'd45230;
      end
      8'd207: begin
        seed_a = 18'd109190;
        seed_b = 18'd44904;
      end
      8'd208: begin
        seed_a = 18'd108928;
        seed_b = 18'd44581;
      end
      8'd209: begin
        seed_a = 18'd108667;
        seed_b = 18'd44262;
      end
      8'd210: begin
        seed_a = 18'd108409;
        seed_b = 18'd43947;
      end
      8'd211: begin
        seed_a = 18'd108152;
        seed_b = 18'd43636;
      end
      8'd212: begin
        seed_a = 18'd107898;
        seed_b = 18'd43328;
      end
      8'd213: begin
        seed_a = 18'd107645;
        seed_b = 18'd43024;
      end
      8'd214: begin
        seed_a = 18'd107393;
        seed_b = 18'd42724;
      end
      8'd215: begin
        seed_a = 18'd107144;
        seed_b = 18'd42427;
      end
      8'd216: begin
        seed_a = 18'd106896;
        seed_b = 18'd42133;
      end
      8'd217: begin
        seed_a = 18'd106650;
        seed_b = 18'd41843;
      end
      8'd218: begin
        seed_a = 18'd106406;
        seed_b = 18'd41556;
      end
      8'd219: begin
        seed_a = 18'd106163;
        seed_b = 18'd41272;
      end
      8'd220: begin
        seed_a = 18'd105922;
        seed_b = 18'd40992;
      end
      8'd221: begin
        seed_a = 18'd105683;
        seed_b = 18'd40715;
      end
      8'd222: begin
        seed_a = 18'd105445;
        seed_b = 18'd40440;
      end
      8'd223: begin
        seed_a = 18'd105209;
        seed_b = 18'd40169;
      end
      8'd224: begin
        seed_a = 18'd104974;
        seed_b = 18'd39901;
      end
      8'd225: begin
        seed_a = 18'd104741;
        seed_b = 18'd39636;
      end
      8'd226: begin
        seed_a = 18'd104510;
        seed_b = 18'd39374;
      end
      8'd227: begin
        seed_a = 18'd104280;
        seed_b = 18'd39114;
      end
      8'd228: begin
        seed_a = 18'd104051;
        seed_b = 18'd38858;
      end
      8'd229: begin
        seed_a = 18'd103824;
        seed_b = 18'd38604;
      end
      8'd230: begin
        seed_a = 18'd103599;
        seed_b = 18'd38353;
      end
      8'd231: begin
        seed_a = 18'd103375;
        seed_b = 18'd38105;
      end
      8'd232: begin
        seed_a = 18'd103152;
        seed_b = 18'd37860;
      end
      8'd233: begin
        seed_a = 18'd102931;
        seed_b = 18'd37617;
      end
      8'd234: begin
        seed_a = 18'd102712;
        seed_b = 18'd37376;
      end
      8'd235: begin
        seed_a = 18'd102493;
        seed_b = 18'd37138;
      end
      8'd236: begin
        seed_a = 18'd102276;
        seed_b = 18'd36903;
      end
      8'd237: begin
        seed_a = 18'd102061;
        seed_b = 18'd36670;
      end
      8'd238: begin
        seed_a = 18'd101847;
        seed_b = 18'd36440;
      end
      8'd239: begin
        seed_a = 18'd101634;
        seed_b = 18'd36212;
      end
      8'd240: begin
        seed_a = 18'd101422;
        seed_b = 18'd35986;
      end
      8'd241: begin
        seed_a = 18'd101212;
        seed_b = 18'd35763;
      end
      8'd242: begin
        seed_a = 18'd101003;
        seed_b = 18'd35542;
      end
      8'd243: begin
        seed_a = 18'd100796;
        seed_b = 18'd35323;
      end
      8'd244: begin
        seed_a = 18'd100589;
        seed_b = 18'd35107;
      end
      8'd245: begin
        seed_a = 18'd100384;
        seed_b = 18'd34893;
      end
      8'd246: begin
        seed_a = 18'd100180;
        seed_b = 18'd34680;
      end
      8'd247: begin
        seed_a = 18'd99978;
        seed_b = 18'd34470;
      end
      8'd248: begin
        seed_a = 18'd99776;
        seed_b = 18'd34263;
      end
      8'd249: begin
        seed_a = 18'd99576;
        seed_b = 18'd34057;
      end
      8'd250: begin
        seed_a = 18'd99377;
        seed_b = 18'd33853;
      end
      8'd251: begin
        seed_a = 18'd99180;
        seed_b = 18'd33651;
      end
      8'd252: begin
        seed_a = 18'd98983;
        seed_b = 18'd33452;
      end
      8'd253: begin
        seed_a = 18'd98788;
        seed_b = 18'd33254;
      end
      8'd254: begin
        seed_a = 18'd98593;
        seed_b = 18'd33058;
      end
      8'd255: begin
        seed_a = 18'd98400;
        seed_b = 18'd32864;
      end
      default: begin
        seed_a = '0;
        seed_b = '0;
      end
    endcase
  end

endmodule
