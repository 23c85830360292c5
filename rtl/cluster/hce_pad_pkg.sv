// hce_pad_pkg: types and byte functions shared by the modules of the padding unit (hce_pad).
// Function : lane phases, buffer formats, the SP 800-185 encodings (left_encode of a string
//            length, right_encode of the KMAC output length), the prefix recipes of cSHAKE,
//            HMAC and KMAC, and the byte moves of the packer written as AND-OR selects.
// Latency  : none (definitions only).
// Handshake: none.
package hce_pad_pkg;

  import hce_pkg::*;
  import hce_cluster_pkg::*;

  // Steps of one lane. A prefix is one or two bytepad groups built from a recipe
  // (hce_pfx_recipe_t); the tail is right_encode(L) after a KMAC message.
  typedef enum logic [3:0] {
    PH_IDLE     = 4'd0,
    PH_ENC_RATE = 4'd1,  // left_encode(rate)
    PH_ENC0     = 4'd2,  // encoding chunk 0 (left_encode(8 * len0); KMAC: with "KMAC")
    PH_STR0     = 4'd3,  // string 0 bytes
    PH_ENC1     = 4'd4,  // left_encode(8 * len1)
    PH_STR1     = 4'd5,  // string 1 bytes
    PH_FILL     = 4'd6,  // fill to the block boundary
    PH_MSG      = 4'd7,  // message words
    PH_TAIL     = 4'd8,  // right_encode(L) after the message (KMAC)
    PH_FIN      = 4'd9   // padding words after the message
  } hce_pad_phase_e;

  // Block-buffer format of a lane's job.
  typedef enum logic [1:0] {
    KIND_KECCAK = 2'd0,  // little-endian 64-bit lanes
    KIND_SHA512 = 2'd1,  // big-endian 64-bit W, 128-bit length
    KIND_SHA256 = 2'd2   // big-endian 32-bit W in one lane half, 64-bit length
  } hce_pad_kind_e;

  // A chunk of encoding bytes for the packer: byte 0 in bits 7:0, at most 6 bytes.
  typedef struct packed {
    logic [47:0] data;
    logic [3:0]  nbytes;
  } hce_pad_enc_t;

  localparam logic [7:0] HMAC_IPAD = 8'h36;
  localparam logic [7:0] HMAC_OPAD = 8'h5C;
  // left_encode(32) || "KMAC": encode_string(N) of the KMAC function name.
  localparam logic [47:0] KMAC_NAME_ENC = 48'h43_41_4D_4B_20_01;

  // left_encode of a byte count in bits (SP 800-185, section 2.3.1): 8 * 65535 < 2^24, so at
  // most three value bytes.
  function automatic hce_pad_enc_t left_encode_bits(logic [15:0] len);
    logic [18:0] x;
    hce_pad_enc_t enc;
    x = {len, 3'b000};
    if (x[18:16] != '0) begin
      enc.data   = {16'd0, x[7:0], x[15:8], 5'b00000, x[18:16], 8'd3};
      enc.nbytes = 4'd4;
    end else if (x[15:8] != '0) begin
      enc.data   = {24'd0, x[7:0], x[15:8], 8'd2};
      enc.nbytes = 4'd3;
    end else begin
      enc.data   = {32'd0, x[7:0], 8'd1};
      enc.nbytes = 4'd2;
    end
    return enc;
  endfunction

  // right_encode of the KMAC output length in bits (SP 800-185, section 2.3.1): the value
  // bytes big-endian without a leading zero byte (at least one), then their number.
  function automatic hce_pad_enc_t right_encode_bits(logic [LEN_W+2:0] l);
    logic [39:0] x;
    hce_pad_enc_t enc;
    x = 40'(l);
    if (x[39:32] != '0) begin
      enc.data   = {8'd5, x[7:0], x[15:8], x[23:16], x[31:24], x[39:32]};
      enc.nbytes = 4'd6;
    end else if (x[31:24] != '0) begin
      enc.data   = {8'd0, 8'd4, x[7:0], x[15:8], x[23:16], x[31:24]};
      enc.nbytes = 4'd5;
    end else if (x[23:16] != '0) begin
      enc.data   = {16'd0, 8'd3, x[7:0], x[15:8], x[23:16]};
      enc.nbytes = 4'd4;
    end else if (x[15:8] != '0) begin
      enc.data   = {24'd0, 8'd2, x[7:0], x[15:8]};
      enc.nbytes = 4'd3;
    end else begin
      enc.data   = {32'd0, 8'd1, x[7:0]};
      enc.nbytes = 4'd2;
    end
    return enc;
  endfunction

  // Recipe of a job's first prefix group: the cSHAKE recipe of the job, or the one the MAC
  // framing implies.
  //   HMAC : no encodings, string 0 = K from the key port, xor and fill 0x36 / 0x5C.
  //   KMAC : left_encode(rate), chunk 0 = encode_string("KMAC") (no string 0),
  //          left_encode(8 * s_len), string 1 = S from the auxiliary segment, fill 0.
  function automatic hce_pfx_recipe_t first_recipe(
      hce_pfx_recipe_t pfx, hce_pad_mac_e mac, logic [KEY_BYTES_W-1:0] key_len, logic [15:0] s_len);
    hce_pfx_recipe_t r;
    r = pfx;
    case (mac)
      PAD_MAC_IPAD, PAD_MAC_OPAD: begin
        r.enable    = 1'b1;
        r.enc_rate  = 1'b0;
        r.enc0      = 1'b0;
        r.enc1      = 1'b0;
        r.len0      = 16'(key_len);
        r.len1      = '0;
        r.src       = PFX_SRC_KEY;
        r.xor_byte  = (mac == PAD_MAC_IPAD) ? HMAC_IPAD : HMAC_OPAD;
        r.fill_byte = (mac == PAD_MAC_IPAD) ? HMAC_IPAD : HMAC_OPAD;
      end
      PAD_MAC_KMAC: begin
        r.enable    = 1'b1;
        r.enc_rate  = 1'b1;
        r.enc0      = 1'b1;
        r.enc1      = 1'b1;
        r.len0      = '0;
        r.len1      = s_len;
        r.src       = PFX_SRC_AUX;
        r.xor_byte  = '0;
        r.fill_byte = '0;
      end
      default: ;
    endcase
    return r;
  endfunction

  // Chunk 0 of the first group: left_encode(8 * len0), or encode_string("KMAC").
  function automatic hce_pad_enc_t first_enc0(logic [15:0] len0, hce_pad_mac_e mac);
    hce_pad_enc_t enc;
    enc = left_encode_bits(len0);
    if (mac == PAD_MAC_KMAC) begin
      enc.data   = KMAC_NAME_ENC;
      enc.nbytes = 4'd6;
    end
    return enc;
  endfunction

  // Chunk 1 of the first group: left_encode(8 * len1) of the recipe (KMAC: of S).
  function automatic hce_pad_enc_t first_enc1(logic [15:0] len1, hce_pad_mac_e mac,
                                              logic [15:0] s_len);
    return left_encode_bits((mac == PAD_MAC_KMAC) ? s_len : len1);
  endfunction

  // Second group of KMAC: bytepad(encode_string(K), rate), K from the key port.
  function automatic hce_pfx_recipe_t kmac_key_recipe(logic [KEY_BYTES_W-1:0] key_len);
    hce_pfx_recipe_t r;
    r.enable    = 1'b1;
    r.enc_rate  = 1'b1;
    r.enc0      = 1'b1;
    r.enc1      = 1'b0;
    r.len0      = 16'(key_len);
    r.len1      = '0;
    r.src       = PFX_SRC_KEY;
    r.xor_byte  = '0;
    r.fill_byte = '0;
    return r;
  endfunction

  // Prefix steps in order; steps without bytes are skipped.
  function automatic hce_pad_phase_e pfx_after(hce_pad_phase_e ph, logic enc0, logic has0,
                                               logic enc1, logic has1);
    hce_pad_phase_e nxt;
    case (ph)
      PH_IDLE, PH_ENC_RATE: begin
        nxt = enc0 ? PH_ENC0 : has0 ? PH_STR0 : enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      end
      PH_ENC0: nxt = has0 ? PH_STR0 : enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      PH_STR0: nxt = enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      PH_ENC1: nxt = has1 ? PH_STR1 : PH_FILL;
      default: nxt = PH_FILL;
    endcase
    return nxt;
  endfunction

  function automatic logic [WORD_W-1:0] byte_mask(logic [3:0] nbytes);
    logic [WORD_W-1:0] mask;
    for (int b = 0; b < WORD_BYTES; b++) begin
      mask[8*b+:8] = (4'(b) < nbytes) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  // Byte moves written as AND-OR selects of a decoded shift amount: no barrel shifter that
  // synthesis could share between the lanes behind the lane select, no priority chain.
  function automatic logic [WORD_W-1:0] bytes_down(logic [WORD_W-1:0] w, logic [2:0] n);
    logic [WORD_W-1:0] r;
    r = '0;
    for (int k = 0; k < WORD_BYTES; k++) begin
      for (int j = 0; j < WORD_BYTES; j++) begin
        r[8*k+:8] = r[8*k+:8] | (w[8*j+:8] & {8{(j - k) == int'(n)}});
      end
    end
    return r;
  endfunction

  function automatic logic [119:0] bytes_up(logic [WORD_W-1:0] w, logic [2:0] n);
    logic [119:0] r;
    r = '0;
    for (int k = 0; k < 15; k++) begin
      for (int j = 0; j < WORD_BYTES; j++) begin
        r[8*k+:8] = r[8*k+:8] | (w[8*j+:8] & {8{(k - j) == int'(n)}});
      end
    end
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] byte_at(logic [7:0] v, logic [2:0] n);
    logic [WORD_W-1:0] r;
    for (int k = 0; k < WORD_BYTES; k++) begin
      r[8*k+:8] = (3'(k) == n) ? v : 8'h00;
    end
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] bswap64(logic [WORD_W-1:0] w);
    logic [WORD_W-1:0] r;
    for (int b = 0; b < WORD_BYTES; b++) begin
      r[8*b+:8] = w[8*(WORD_BYTES-1-b)+:8];
    end
    return r;
  endfunction

  function automatic logic [31:0] bswap32(logic [31:0] w);
    return {w[7:0], w[15:8], w[23:16], w[31:24]};
  endfunction

  function automatic hce_pad_kind_e kind_of(hce_alg_e alg);
    hce_pad_kind_e kind;
    if (alg_is_keccak(alg)) begin
      kind = KIND_KECCAK;
    end else if (alg_is_sha256_family(alg)) begin
      kind = KIND_SHA256;
    end else begin
      kind = KIND_SHA512;
    end
    return kind;
  endfunction

  // Keccak domain suffix with the first pad bit: SHA-3 0x06, SHAKE 0x1F, cSHAKE and KMAC 0x04
  // (a cSHAKE with empty N and S is SHAKE).
  function automatic logic [7:0] suffix_of(hce_alg_e alg, logic xof_plain);
    logic [7:0] suffix;
    if ((alg == ALG_SHAKE128) || (alg == ALG_SHAKE256) || xof_plain) begin
      suffix = 8'h1F;
    end else if ((alg == ALG_CSHAKE128) || (alg == ALG_CSHAKE256)) begin
      suffix = 8'h04;
    end else begin
      suffix = 8'h06;
    end
    return suffix;
  endfunction

endpackage
