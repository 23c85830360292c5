// hce_csr_inl: inline stream registers of the CSR block (aclk; builds with INLINE_EN only).
// Function : global registers INL_CTRL..INL_RING_IDX (REG_INL_*) and the 16 stream profiles
//            (PRF_BASE + tid * PRF_STRIDE, words PRF_*). A profile's fields are written only
//            while it is disabled; a write to an enabled profile other than clearing
//            PRF_CTRL[0] is ignored (OKAY). Profile enable takes effect at once (the string
//            cache is not built: the inline unit treats a profile with string lengths as it
//            treats any other). INL_CTRL[1] write 1 pulses flush_o and reads flush_busy_i.
//            Counters count the unit's pulses: packets received (wrapping), STREAM_TID and
//            too-long packets (16-bit halves, saturating), poisoned packets (saturating); a
//            write clears the register.
// Latency  : reads combinational from flops (registered by the front end); writes at the next
//            edge; prof_o and enable_o are flops.
// Handshake: register port: one access per cycle, applied when wr_valid_i and hit. Pulses in
//            and out are single-cycle.
module hce_csr_inl
  import hce_pkg::*;
  import hce_inline_pkg::*;
(
    input  logic                                   clk_i,          // aclk
    input  logic                                   rst_ni,         // reset, active low
    // Register port from the CSR front end
    input  logic                                   wr_valid_i,     // apply a write
    input  logic          [  CSR_ADDR_W-1:0]       wr_addr_i,      // byte address
    input  logic          [            31:0]       wr_data_i,      // write data
    input  logic          [             3:0]       wr_strb_i,      // byte strobes
    output logic                                   wr_hit_o,       // address is mapped here
    output logic                                   wr_ro_o,        // register is read-only
    input  logic          [  CSR_ADDR_W-1:0]       rd_addr_i,      // byte address
    output logic                                   rd_hit_o,       // address is mapped here
    output logic          [            31:0]       rd_data_o,      // read data
    // Inline unit control
    output hce_inl_prof_t [INL_PROFILES-1:0]       prof_o,         // stream profiles
    output logic                                   enable_o,       // INL_CTRL.enable
    output logic                                   flush_o,        // pulse: start a flush
    input  logic                                   flush_busy_i,   // flush running
    input  logic          [             7:0]       pkt_cnt_i,      // packets in the table
    input  logic          [            31:0]       free_bytes_i,   // free buffer bytes
    input  logic                                   cnt_pkt_i,      // pulse: packet in
    input  logic                                   cnt_tid_err_i,  // pulse: STREAM_TID packet
    input  logic                                   cnt_tl_i,       // pulse: too-long packet
    input  logic                                   cnt_poison_i,   // pulse: poisoned packet
    input  logic          [INL_PROFILES-1:0][15:0] ring_idx_i      // next digest-ring index
);

  localparam int unsigned PRF_WORDS = PRF_STRIDE / 4;
  localparam int unsigned PW = $clog2(INL_PROFILES);

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  // Decoded access: global register offset or profile and word.
  typedef struct packed {
    logic          glb;   // one of REG_INL_*
    logic          prf;   // a profile word
    logic [PW-1:0] tid;   // profile
    logic [2:0]    word;  // word inside the profile block (glb: register index)
  } dec_t;

  function automatic dec_t decode(logic [CSR_ADDR_W-3:0] word_addr);
    dec_t  d;
    addr_t a;
    a      = {word_addr, 2'b00};
    d      = '0;
    d.glb  = (a >= addr_t'(REG_INL_CTRL)) && (a <= addr_t'(REG_INL_RING_IDX));
    d.prf  = (a >= addr_t'(PRF_BASE)) && (a < addr_t'(PRF_BASE + INL_PROFILES * PRF_STRIDE));
    d.tid  = PW'((a - addr_t'(PRF_BASE)) >> $clog2(PRF_STRIDE));
    d.word = d.glb ? 3'((a - addr_t'(REG_INL_CTRL)) >> 2) : 3'(a >> 2);
    return d;
  endfunction

  localparam logic [2:0] G_CTRL = 3'((REG_INL_CTRL - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_STATUS = 3'((REG_INL_STATUS - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_FREE = 3'((REG_INL_FREE - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_PKT_CNT = 3'((REG_INL_PKT_CNT - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_ERR_CNT = 3'((REG_INL_ERR_CNT - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_POISON_CNT = 3'((REG_INL_POISON_CNT - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_RING_SEL = 3'((REG_INL_RING_SEL - REG_INL_CTRL) / 4);
  localparam logic [2:0] G_RING_IDX = 3'((REG_INL_RING_IDX - REG_INL_CTRL) / 4);

  if (PRF_WORDS != 8) begin : gen_err_stride
    $error("hce_csr_inl: a profile block is 8 words");
  end

  dec_t                                         wr_dec;
  dec_t                                         rd_dec;
  logic [            31:0]                      wr_mask;
  logic                                         wr_glb;
  logic                                         wr_prf;
  // Profile words as stored (word 0 is PRF_CTRL).
  logic [INL_PROFILES-1:0][PRF_WORDS-1:0][31:0] prf_q;
  logic [INL_PROFILES-1:0]                      prf_en;
  // Global registers
  logic                                         ctrl_en_q;
  logic                                         flush_q;
  logic [            31:0]                      pkt_cnt_q;
  logic [            15:0]                      tid_cnt_q;
  logic [            15:0]                      tl_cnt_q;
  logic [            31:0]                      poison_cnt_q;
  logic [          PW-1:0]                      ring_sel_q;

  // Byte offset bits are ignored, as in every register block.
  assign wr_dec = decode(wr_addr_i[CSR_ADDR_W-1:2]);
  assign rd_dec = decode(rd_addr_i[CSR_ADDR_W-1:2]);
  assign wr_glb = wr_valid_i && wr_dec.glb;
  assign wr_prf = wr_valid_i && wr_dec.prf;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end

  assign wr_hit_o = wr_dec.glb || wr_dec.prf;
  assign wr_ro_o  = wr_dec.glb &&
      ((wr_dec.word == G_STATUS) || (wr_dec.word == G_FREE) || (wr_dec.word == G_RING_IDX));
  assign rd_hit_o = rd_dec.glb || rd_dec.prf;

  // ---------------------------------------------------------------------------------------------
  // Profiles: a disabled profile takes byte-masked writes of every word; an enabled one takes
  // only the clearing of its enable bit, so a packet's snapshot never sees a half-written set.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < INL_PROFILES; p++) begin
      prf_en[p] = prf_q[p][0][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prf_q <= '0;
    end else if (wr_prf) begin
      if (!prf_en[wr_dec.tid]) begin
        prf_q[wr_dec.tid][wr_dec.word] <=
            (prf_q[wr_dec.tid][wr_dec.word] & ~wr_mask) | (wr_data_i & wr_mask);
      end else if ((wr_dec.word == 3'(PRF_CTRL / 4)) && wr_strb_i[0] && !wr_data_i[0]) begin
        prf_q[wr_dec.tid][0][0] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < INL_PROFILES; p++) begin
      prof_o[p].enable   = prf_q[p][PRF_CTRL/4][0];
      prof_o[p].mode     = hce_inl_mode_e'(prf_q[p][PRF_CTRL/4][1]);
      prof_o[p].op       = hce_inl_op_e'(prf_q[p][PRF_CTRL/4][3:2]);
      prof_o[p].alg      = prf_q[p][PRF_CTRL/4][7:4];
      prof_o[p].queue    = prf_q[p][PRF_CTRL/4][8+:QID_W];
      prof_o[p].key_slot = prf_q[p][PRF_CTRL/4][16+:KEY_ID_W];
      prof_o[p].weight   = prf_q[p][PRF_CTRL/4][31:24];
      prof_o[p].out_len  = prf_q[p][PRF_OUT_LEN/4][INL_OUT_LEN_W-1:0];
      prof_o[p].max_len  = prf_q[p][PRF_MAX_LEN/4][LEN_W-1:0];
    end
  end

  // Read value of a profile word: undefined bits read 0, weight and slot count 0 read as 1.
  function automatic logic [31:0] prf_read(logic [PRF_WORDS-1:0][31:0] w, logic [2:0] word);
    logic [31:0] v;
    v = w[word];
    case (32'(word))
      PRF_CTRL / 4: begin
        v[15:8+QID_W] = '0;
        if (v[31:24] == '0) begin
          v[31:24] = 8'd1;
        end
      end
      PRF_OUT_LEN / 4: v[31:INL_OUT_LEN_W] = '0;
      PRF_RING_HI / 4: begin
        if (v[31:16] == '0) begin
          v[31:16] = 16'd1;
        end
      end
      default: ;
    endcase
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q  <= 1'b0;
      flush_q    <= 1'b0;
      ring_sel_q <= '0;
    end else begin
      flush_q <= wr_glb && (wr_dec.word == G_CTRL) && wr_strb_i[0] && wr_data_i[1];
      if (wr_glb && (wr_dec.word == G_CTRL) && wr_strb_i[0]) begin
        ctrl_en_q <= wr_data_i[0];
      end
      if (wr_glb && (wr_dec.word == G_RING_SEL) && wr_strb_i[0]) begin
        ring_sel_q <= wr_data_i[PW-1:0];
      end
    end
  end

  assign enable_o = ctrl_en_q;
  assign flush_o  = flush_q;

  // Counters: a write clears; an event in the cycle of the write is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_cnt_q    <= '0;
      tid_cnt_q    <= '0;
      tl_cnt_q     <= '0;
      poison_cnt_q <= '0;
    end else begin
      if (wr_glb && (wr_dec.word == G_PKT_CNT)) begin
        pkt_cnt_q <= '0;
      end else if (cnt_pkt_i) begin
        pkt_cnt_q <= pkt_cnt_q + 32'd1;
      end
      if (wr_glb && (wr_dec.word == G_ERR_CNT)) begin
        tid_cnt_q <= '0;
        tl_cnt_q  <= '0;
      end else begin
        if (cnt_tid_err_i && (tid_cnt_q != '1)) begin
          tid_cnt_q <= tid_cnt_q + 16'd1;
        end
        if (cnt_tl_i && (tl_cnt_q != '1)) begin
          tl_cnt_q <= tl_cnt_q + 16'd1;
        end
      end
      if (wr_glb && (wr_dec.word == G_POISON_CNT)) begin
        poison_cnt_q <= '0;
      end else if (cnt_poison_i && (poison_cnt_q != '1)) begin
        poison_cnt_q <= poison_cnt_q + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_data_o = '0;
    if (rd_dec.prf) begin
      rd_data_o = prf_read(prf_q[rd_dec.tid], rd_dec.word);
    end else if (rd_dec.glb) begin
      case (rd_dec.word)
        G_CTRL:       rd_data_o = {30'd0, flush_busy_i || flush_q, ctrl_en_q};
        G_STATUS:     rd_data_o = {16'd0, pkt_cnt_i, 6'd0, pkt_cnt_i == '0, flush_busy_i};
        G_FREE:       rd_data_o = free_bytes_i;
        G_PKT_CNT:    rd_data_o = pkt_cnt_q;
        G_ERR_CNT:    rd_data_o = {tl_cnt_q, tid_cnt_q};
        G_POISON_CNT: rd_data_o = poison_cnt_q;
        G_RING_SEL:   rd_data_o = 32'(ring_sel_q);
        G_RING_IDX:   rd_data_o = {16'd0, ring_idx_i[ring_sel_q]};
        default:      rd_data_o = '0;
      endcase
    end
  end

endmodule
