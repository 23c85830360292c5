// hce_core_rom: constant ROM of the unified core and the SHA-2 initial hash values.
// Function : one 168 x 64-bit table addressed by a mode base plus the round counter: SHA-256 K
//            at 0-63 (32-bit values, zero-extended), SHA-512 K at 64-143 (FIPS 180-4 section
//            4.2.2 and 4.2.3), Keccak-f[1600] round constants RC at 144-167 (FIPS 202 section
//            3.2.5). Addresses past 167 read zero. A second, combinational table gives the
//            eight SHA-2 initial hash values of an algorithm (FIPS 180-4 section 5.3); 32-bit
//            values are repeated in both halves so that either lane can load them.
// Latency  : rom_data_o is registered: it shows the word of the address presented in the
//            previous cycle with rom_en_i high (with ROUNDS = 2 rom_data1_o the entry at that
//            address with bit 0 set: K_t+1 of an even SHA-2 address). iv_o is combinational.
// Handshake: none.
module hce_core_rom
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // SHA-2 rounds per cycle (2: rom_data1_o reads K_t+1)
) (
    input  logic                                  clk_i,        // eclk
    // Round-constant table
    input  logic                                  rom_en_i,     // load rom_data_o
    input  logic     [ROM_ADDR_W-1:0]             rom_addr_i,   // mode base + round index
    output logic     [    WORD_W-1:0]             rom_data_o,   // registered constant
    output logic     [    WORD_W-1:0]             rom_data1_o,  // odd entry beside an even address
    // Initial hash values
    input  hce_alg_e                              iv_alg_i,     // SHA-2 algorithm
    output logic     [   H_WORDS-1:0][WORD_W-1:0] iv_o          // H0..H7 initial values
);

  logic [WORD_W-1:0] rom_data_d;
  logic [WORD_W-1:0] rom_data_q;

  // Constant table (FIPS 180-4 section 4.2, FIPS 202 section 3.2.5).
  function automatic logic [WORD_W-1:0] rom_word(logic [ROM_ADDR_W-1:0] addr);
    logic [WORD_W-1:0] word;
    unique case (addr)
      8'd0: word = 64'h00000000428a2f98;
      8'd1: word = 64'h0000000071374491;
      8'd2: word = 64'h00000000b5c0fbcf;
      8'd3: word = 64'h00000000e9b5dba5;
      8'd4: word = 64'h000000003956c25b;
      8'd5: word = 64'h0000000059f111f1;
      8'd6: word = 64'h00000000923f82a4;
      8'd7: word = 64'h00000000ab1c5ed5;
      8'd8: word = 64'h00000000d807aa98;
      8'd9: word = 64'h0000000012835b01;
      8'd10: word = 64'h00000000243185be;
      8'd11: word = 64'h00000000550c7dc3;
      8'd12: word = 64'h0000000072be5d74;
      8'd13: word = 64'h0000000080deb1fe;
      8'd14: word = 64'h000000009bdc06a7;
      8'd15: word = 64'h00000000c19bf174;
      8'd16: word = 64'h00000000e49b69c1;
      8'd17: word = 64'h00000000efbe4786;
      8'd18: word = 64'h000000000fc19dc6;
      8'd19: word = 64'h00000000240ca1cc;
      8'd20: word = 64'h000000002de92c6f;
      8'd21: word = 64'h000000004a7484aa;
      8'd22: word = 64'h000000005cb0a9dc;
      8'd23: word = 64'h0000000076f988da;
      8'd24: word = 64'h00000000983e5152;
      8'd25: word = 64'h00000000a831c66d;
      8'd26: word = 64'h00000000b00327c8;
      8'd27: word = 64'h00000000bf597fc7;
      8'd28: word = 64'h00000000c6e00bf3;
      8'd29: word = 64'h00000000d5a79147;
      8'd30: word = 64'h0000000006ca6351;
      8'd31: word = 64'h0000000014292967;
      8'd32: word = 64'h0000000027b70a85;
      8'd33: word = 64'h000000002e1b2138;
      8'd34: word = 64'h000000004d2c6dfc;
      8'd35: word = 64'h0000000053380d13;
      8'd36: word = 64'h00000000650a7354;
      8'd37: word = 64'h00000000766a0abb;
      8'd38: word = 64'h0000000081c2c92e;
      8'd39: word = 64'h0000000092722c85;
      8'd40: word = 64'h00000000a2bfe8a1;
      8'd41: word = 64'h00000000a81a664b;
      8'd42: word = 64'h00000000c24b8b70;
      8'd43: word = 64'h00000000c76c51a3;
      8'd44: word = 64'h00000000d192e819;
      8'd45: word = 64'h00000000d6990624;
      8'd46: word = 64'h00000000f40e3585;
      8'd47: word = 64'h00000000106aa070;
      8'd48: word = 64'h0000000019a4c116;
      8'd49: word = 64'h000000001e376c08;
      8'd50: word = 64'h000000002748774c;
      8'd51: word = 64'h0000000034b0bcb5;
      8'd52: word = 64'h00000000391c0cb3;
      8'd53: word = 64'h000000004ed8aa4a;
      8'd54: word = 64'h000000005b9cca4f;
      8'd55: word = 64'h00000000682e6ff3;
      8'd56: word = 64'h00000000748f82ee;
      8'd57: word = 64'h0000000078a5636f;
      8'd58: word = 64'h0000000084c87814;
      8'd59: word = 64'h000000008cc70208;
      8'd60: word = 64'h0000000090befffa;
      8'd61: word = 64'h00000000a4506ceb;
      8'd62: word = 64'h00000000bef9a3f7;
      8'd63: word = 64'h00000000c67178f2;
      8'd64: word = 64'h428a2f98d728ae22;
      8'd65: word = 64'h7137449123ef65cd;
      8'd66: word = 64'hb5c0fbcfec4d3b2f;
      8'd67: word = 64'he9b5dba58189dbbc;
      8'd68: word = 64'h3956c25bf348b538;
      8'd69: word = 64'h59f111f1b605d019;
      8'd70: word = 64'h923f82a4af194f9b;
      8'd71: word = 64'hab1c5ed5da6d8118;
      8'd72: word = 64'hd807aa98a3030242;
      8'd73: word = 64'h12835b0145706fbe;
      8'd74: word = 64'h243185be4ee4b28c;
      8'd75: word = 64'h550c7dc3d5ffb4e2;
      8'd76: word = 64'h72be5d74f27b896f;
      8'd77: word = 64'h80deb1fe3b1696b1;
      8'd78: word = 64'h9bdc06a725c71235;
      8'd79: word = 64'hc19bf174cf692694;
      8'd80: word = 64'he49b69c19ef14ad2;
      8'd81: word = 64'hefbe4786384f25e3;
      8'd82: word = 64'h0fc19dc68b8cd5b5;
      8'd83: word = 64'h240ca1cc77ac9c65;
      8'd84: word = 64'h2de92c6f592b0275;
      8'd85: word = 64'h4a7484aa6ea6e483;
      8'd86: word = 64'h5cb0a9dcbd41fbd4;
      8'd87: word = 64'h76f988da831153b5;
      8'd88: word = 64'h983e5152ee66dfab;
      8'd89: word = 64'ha831c66d2db43210;
      8'd90: word = 64'hb00327c898fb213f;
      8'd91: word = 64'hbf597fc7beef0ee4;
      8'd92: word = 64'hc6e00bf33da88fc2;
      8'd93: word = 64'hd5a79147930aa725;
      8'd94: word = 64'h06ca6351e003826f;
      8'd95: word = 64'h142929670a0e6e70;
      8'd96: word = 64'h27b70a8546d22ffc;
      8'd97: word = 64'h2e1b21385c26c926;
      8'd98: word = 64'h4d2c6dfc5ac42aed;
      8'd99: word = 64'h53380d139d95b3df;
      8'd100: word = 64'h650a73548baf63de;
      8'd101: word = 64'h766a0abb3c77b2a8;
      8'd102: word = 64'h81c2c92e47edaee6;
      8'd103: word = 64'h92722c851482353b;
      8'd104: word = 64'ha2bfe8a14cf10364;
      8'd105: word = 64'ha81a664bbc423001;
      8'd106: word = 64'hc24b8b70d0f89791;
      8'd107: word = 64'hc76c51a30654be30;
      8'd108: word = 64'hd192e819d6ef5218;
      8'd109: word = 64'hd69906245565a910;
      8'd110: word = 64'hf40e35855771202a;
      8'd111: word = 64'h106aa07032bbd1b8;
      8'd112: word = 64'h19a4c116b8d2d0c8;
      8'd113: word = 64'h1e376c085141ab53;
      8'd114: word = 64'h2748774cdf8eeb99;
      8'd115: word = 64'h34b0bcb5e19b48a8;
      8'd116: word = 64'h391c0cb3c5c95a63;
      8'd117: word = 64'h4ed8aa4ae3418acb;
      8'd118: word = 64'h5b9cca4f7763e373;
      8'd119: word = 64'h682e6ff3d6b2b8a3;
      8'd120: word = 64'h748f82ee5defb2fc;
      8'd121: word = 64'h78a5636f43172f60;
      8'd122: word = 64'h84c87814a1f0ab72;
      8'd123: word = 64'h8cc702081a6439ec;
      8'd124: word = 64'h90befffa23631e28;
      8'd125: word = 64'ha4506cebde82bde9;
      8'd126: word = 64'hbef9a3f7b2c67915;
      8'd127: word = 64'hc67178f2e372532b;
      8'd128: word = 64'hca273eceea26619c;
      8'd129: word = 64'hd186b8c721c0c207;
      8'd130: word = 64'heada7dd6cde0eb1e;
      8'd131: word = 64'hf57d4f7fee6ed178;
      8'd132: word = 64'h06f067aa72176fba;
      8'd133: word = 64'h0a637dc5a2c898a6;
      8'd134: word = 64'h113f9804bef90dae;
      8'd135: word = 64'h1b710b35131c471b;
      8'd136: word = 64'h28db77f523047d84;
      8'd137: word = 64'h32caab7b40c72493;
      8'd138: word = 64'h3c9ebe0a15c9bebc;
      8'd139: word = 64'h431d67c49c100d4c;
      8'd140: word = 64'h4cc5d4becb3e42b6;
      8'd141: word = 64'h597f299cfc657e2a;
      8'd142: word = 64'h5fcb6fab3ad6faec;
      8'd143: word = 64'h6c44198c4a475817;
      8'd144: word = 64'h0000000000000001;
      8'd145: word = 64'h0000000000008082;
      8'd146: word = 64'h800000000000808a;
      8'd147: word = 64'h8000000080008000;
      8'd148: word = 64'h000000000000808b;
      8'd149: word = 64'h0000000080000001;
      8'd150: word = 64'h8000000080008081;
      8'd151: word = 64'h8000000000008009;
      8'd152: word = 64'h000000000000008a;
      8'd153: word = 64'h0000000000000088;
      8'd154: word = 64'h0000000080008009;
      8'd155: word = 64'h000000008000000a;
      8'd156: word = 64'h000000008000808b;
      8'd157: word = 64'h800000000000008b;
      8'd158: word = 64'h8000000000008089;
      8'd159: word = 64'h8000000000008003;
      8'd160: word = 64'h8000000000008002;
      8'd161: word = 64'h8000000000000080;
      8'd162: word = 64'h000000000000800a;
      8'd163: word = 64'h800000008000000a;
      8'd164: word = 64'h8000000080008081;
      8'd165: word = 64'h8000000000008080;
      8'd166: word = 64'h0000000080000001;
      8'd167: word = 64'h8000000080008008;
      default: word = '0;
    endcase
    return word;
  endfunction

  assign rom_data_d = rom_word(rom_addr_i);

  // Registered output: the read path ends in a flop, so the decode does not add to the round.
  always_ff @(posedge clk_i) begin
    if (rom_en_i) begin
      rom_data_q <= rom_data_d;
    end
  end

  assign rom_data_o = rom_data_q;

  // Two rounds per cycle: the odd entry beside the even address (bit 0 forced, no adder).
  if (ROUNDS == 2) begin : gen_k1
    logic [WORD_W-1:0] rom_data1_q;

    always_ff @(posedge clk_i) begin
      if (rom_en_i) begin
        rom_data1_q <= rom_word({rom_addr_i[ROM_ADDR_W-1:1], 1'b1});
      end
    end

    assign rom_data1_o = rom_data1_q;
  end else begin : gen_k1_off
    assign rom_data1_o = '0;
  end

  // SHA-2 initial hash values; Keccak algorithms read zero (the core clears the state instead).
  always_comb begin
    iv_o = '0;
    unique case (iv_alg_i)
      ALG_SHA224: begin
        iv_o[0] = {2{32'hc1059ed8}};
        iv_o[1] = {2{32'h367cd507}};
        iv_o[2] = {2{32'h3070dd17}};
        iv_o[3] = {2{32'hf70e5939}};
        iv_o[4] = {2{32'hffc00b31}};
        iv_o[5] = {2{32'h68581511}};
        iv_o[6] = {2{32'h64f98fa7}};
        iv_o[7] = {2{32'hbefa4fa4}};
      end
      ALG_SHA256: begin
        iv_o[0] = {2{32'h6a09e667}};
        iv_o[1] = {2{32'hbb67ae85}};
        iv_o[2] = {2{32'h3c6ef372}};
        iv_o[3] = {2{32'ha54ff53a}};
        iv_o[4] = {2{32'h510e527f}};
        iv_o[5] = {2{32'h9b05688c}};
        iv_o[6] = {2{32'h1f83d9ab}};
        iv_o[7] = {2{32'h5be0cd19}};
      end
      ALG_SHA384: begin
        iv_o[0] = 64'hcbbb9d5d_c1059ed8;
        iv_o[1] = 64'h629a292a_367cd507;
        iv_o[2] = 64'h9159015a_3070dd17;
        iv_o[3] = 64'h152fecd8_f70e5939;
        iv_o[4] = 64'h67332667_ffc00b31;
        iv_o[5] = 64'h8eb44a87_68581511;
        iv_o[6] = 64'hdb0c2e0d_64f98fa7;
        iv_o[7] = 64'h47b5481d_befa4fa4;
      end
      ALG_SHA512: begin
        iv_o[0] = 64'h6a09e667_f3bcc908;
        iv_o[1] = 64'hbb67ae85_84caa73b;
        iv_o[2] = 64'h3c6ef372_fe94f82b;
        iv_o[3] = 64'ha54ff53a_5f1d36f1;
        iv_o[4] = 64'h510e527f_ade682d1;
        iv_o[5] = 64'h9b05688c_2b3e6c1f;
        iv_o[6] = 64'h1f83d9ab_fb41bd6b;
        iv_o[7] = 64'h5be0cd19_137e2179;
      end
      ALG_SHA512_224: begin
        iv_o[0] = 64'h8c3d37c8_19544da2;
        iv_o[1] = 64'h73e19966_89dcd4d6;
        iv_o[2] = 64'h1dfab7ae_32ff9c82;
        iv_o[3] = 64'h679dd514_582f9fcf;
        iv_o[4] = 64'h0f6d2b69_7bd44da8;
        iv_o[5] = 64'h77e36f73_04c48942;
        iv_o[6] = 64'h3f9d85a8_6a1d36c8;
        iv_o[7] = 64'h1112e6ad_91d692a1;
      end
      ALG_SHA512_256: begin
        iv_o[0] = 64'h22312194_fc2bf72c;
        iv_o[1] = 64'h9f555fa3_c84c64c2;
        iv_o[2] = 64'h2393b86b_6f53b151;
        iv_o[3] = 64'h96387719_5940eabd;
        iv_o[4] = 64'h96283ee2_a88effe3;
        iv_o[5] = 64'hbe5e1e25_53863992;
        iv_o[6] = 64'h2b0199fc_2c85b8aa;
        iv_o[7] = 64'h0eb72ddc_81c52ca2;
      end
      default: iv_o = '0;
    endcase
  end

endmodule
