// hce_csr_axil: AXI4-Lite subordinate front end of the CSR block.
// Function : AW, W and AR each enter a skid buffer (registered ready). A write executes when
//            its address and data are both at the buffer heads and the B register is free; a
//            read executes when the R register is free. Local registers answer in that cycle
//            (reg_* port; reg_wr_stall_i holds a write back, e.g. a key commit while the key
//            port is busy). Engine-domain addresses go over the CSR crossing as one request at a
//            time, shared by the two paths with alternating priority; the path waits for csr_rsp
//            and answers SLVERR when the response has error set. Writes of the registers held on
//            both sides (INJECT, INJECT_BITS, SCRUB_CTRL) are forwarded and applied locally in
//            the cycle their OKAY response is taken; reads of INJECT are forwarded while
//            inj_eng_i. The front end is reset by rst_ni (aresetn only); from the assertion of
//            the register reset int_rst_ni to one cycle after its release every access answers
//            SLVERR without reaching the registers, a forwarded access cut by it too, and no
//            request is offered, so every AXI4-Lite transaction open at an engine-domain reset
//            completes.
// Latency  : local write: AW/W to B 2 cycles; local read: AR to R 2 cycles; one read and one
//            write per cycle sustained. Forwarded: 2 cycles plus the crossing round trip.
// Handshake: AXI4-Lite; csr_req valid/ready (registered valid and payload), csr_rsp valid/ready.
module hce_csr_axil
  import hce_pkg::*;
(
    input  logic                          clk_i,             // aclk
    input  logic                          rst_ni,            // port reset (aresetn only)
    input  logic                          int_rst_ni,        // register reset (either reset)
    // AXI4-Lite subordinate
    input  logic                          s_axil_awvalid_i,  // AW valid
    output logic                          s_axil_awready_o,  // AW ready
    input  logic         [CSR_ADDR_W-1:0] s_axil_awaddr_i,   // AW address
    input  logic                          s_axil_wvalid_i,   // W valid
    output logic                          s_axil_wready_o,   // W ready
    input  logic         [          31:0] s_axil_wdata_i,    // W data
    input  logic         [           3:0] s_axil_wstrb_i,    // W strobes
    output logic                          s_axil_bvalid_o,   // B valid
    input  logic                          s_axil_bready_i,   // B ready
    output logic         [           1:0] s_axil_bresp_o,    // B response
    input  logic                          s_axil_arvalid_i,  // AR valid
    output logic                          s_axil_arready_o,  // AR ready
    input  logic         [CSR_ADDR_W-1:0] s_axil_araddr_i,   // AR address
    output logic                          s_axil_rvalid_o,   // R valid
    input  logic                          s_axil_rready_i,   // R ready
    output logic         [          31:0] s_axil_rdata_o,    // R data
    output logic         [           1:0] s_axil_rresp_o,    // R response
    // Local register port
    output logic                          reg_wr_valid_o,    // write offered this cycle
    output logic         [CSR_ADDR_W-1:0] reg_wr_addr_o,     // write address
    output logic         [          31:0] reg_wr_data_o,     // write data
    output logic         [           3:0] reg_wr_strb_o,     // write strobes
    input  logic                          reg_wr_stall_i,    // write cannot be applied this cycle
    input  logic                          reg_wr_err_i,      // write answers SLVERR
    output logic         [CSR_ADDR_W-1:0] reg_rd_addr_o,     // read address
    input  logic         [          31:0] reg_rd_data_i,     // read data
    input  logic                          reg_rd_err_i,      // read answers SLVERR
    input  logic                          inj_eng_i,         // INJECT target is engine-held
    // CSR crossing to the engine domain
    output logic                          csr_req_valid_o,   // request valid
    input  logic                          csr_req_ready_i,   // request ready
    output hce_csr_req_t                  csr_req_o,         // request
    input  logic                          csr_rsp_valid_i,   // response valid
    output logic                          csr_rsp_ready_o,   // response ready
    input  hce_csr_rsp_t                  csr_rsp_i          // response
);

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    FWD_IDLE = 2'd0,  // no request outstanding
    FWD_REQ  = 2'd1,  // request offered on csr_req
    FWD_RSP  = 2'd2   // waiting for csr_rsp
  } fwd_state_e;

  logic                aw_valid;
  logic                aw_pop;
  addr_t               aw_addr;
  logic                w_valid;
  logic                w_pop;
  logic         [35:0] w_payload;
  logic                ar_valid;
  logic                ar_pop;
  addr_t               ar_addr;
  logic                b_valid_q;
  logic         [ 1:0] b_resp_q;
  logic                b_free;
  logic                r_valid_q;
  logic         [31:0] r_data_q;
  logic         [ 1:0] r_resp_q;
  logic                r_free;
  logic                wr_pending;
  logic                wr_fwd;
  logic                wr_local;
  logic                rd_fwd;
  logic                rd_local;
  fwd_state_e          fwd_state_q;
  fwd_state_e          fwd_state_d;
  logic                fwd_owner_wr_q;  // the outstanding request is the write path's
  logic                fwd_last_wr_q;  // the last request started was a write
  logic                fwd_start;
  logic                fwd_pick_wr;
  logic                fwd_done;
  hce_csr_req_t        csr_req_q;
  logic                wr_is_fwd;  // the head write goes over the crossing
  logic                wr_is_dual;  // ... and is applied locally as well
  logic                rd_is_fwd;
  logic                regs_rst_q;  // registers in reset, until one cycle after the release
  logic                regs_in_rst;  // the registers behind the port are in reset
  logic                wr_cut;  // head write answered SLVERR: registers in reset
  logic                rd_cut;

  // Engine-domain addresses: the key status to context-valid block, and the engine window.
  function automatic logic is_fwd(addr_t addr);
    return ((addr >= addr_t'(REG_KEY_STATUS)) && (addr <= addr_t'(REG_CTX_VALID_HI + 3))) ||
           (addr >= addr_t'(ENG_REG_BASE));
  endfunction

  // Registers held on both sides: the engine copy and the CSR block's copy.
  function automatic logic is_dual(addr_t addr);
    logic [CSR_ADDR_W-3:0] w;
    w = addr[CSR_ADDR_W-1:2];
    return (w == (CSR_ADDR_W - 2)'(REG_INJECT >> 2)) ||
           (w == (CSR_ADDR_W - 2)'(REG_INJECT_BITS >> 2)) ||
           (w == (CSR_ADDR_W - 2)'(REG_SCRUB_CTRL >> 2));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register reset seen from the port. regs_rst_q is set by the register reset as soon as it
  // asserts and clears at the first edge after its release (which is synchronous to clk_i), so
  // the front end cuts every access from the assertion until the registers and the crossing
  // run again. Hazard: the assertion falls between clock edges, so at that one edge the port
  // registers' inputs change asynchronously (a reset-domain crossing); a port register may go
  // metastable at that edge and has the rest of the cycle to resolve, and either value is a
  // legal response.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge int_rst_ni) begin
    if (!int_rst_ni) begin
      regs_rst_q <= 1'b1;
    end else begin
      regs_rst_q <= 1'b0;
    end
  end

  assign regs_in_rst = regs_rst_q;

  // ---------------------------------------------------------------------------------------------
  // Input skid buffers
  // ---------------------------------------------------------------------------------------------
  hce_skid_buf #(
      .WIDTH(CSR_ADDR_W)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_awvalid_i),
      .in_ready_o (s_axil_awready_o),
      .in_data_i  (s_axil_awaddr_i),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_addr)
  );

  hce_skid_buf #(
      .WIDTH(36)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_wvalid_i),
      .in_ready_o (s_axil_wready_o),
      .in_data_i  ({s_axil_wstrb_i, s_axil_wdata_i}),
      .out_valid_o(w_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_payload)
  );

  hce_skid_buf #(
      .WIDTH(CSR_ADDR_W)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_arvalid_i),
      .in_ready_o (s_axil_arready_o),
      .in_data_i  (s_axil_araddr_i),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Path decisions
  // ---------------------------------------------------------------------------------------------
  assign b_free = !b_valid_q || s_axil_bready_i;
  assign r_free = !r_valid_q || s_axil_rready_i;
  assign wr_pending = aw_valid && w_valid;
  assign wr_is_dual = is_dual(aw_addr);
  assign wr_is_fwd = is_fwd(aw_addr) || wr_is_dual;
  assign rd_is_fwd = is_fwd(
      ar_addr
  ) || (({ar_addr[CSR_ADDR_W-1:2], 2'b00} == addr_t'(REG_INJECT)) && inj_eng_i);
  assign wr_cut = wr_pending && b_free && regs_in_rst;
  assign rd_cut = ar_valid && r_free && regs_in_rst;
  assign wr_fwd = wr_pending && wr_is_fwd && !regs_in_rst;
  assign wr_local = wr_pending && !wr_is_fwd && b_free && !reg_wr_stall_i && !regs_in_rst;
  assign rd_fwd = ar_valid && rd_is_fwd && !regs_in_rst;
  assign rd_local = ar_valid && !rd_is_fwd && r_free && !regs_in_rst;

  // A dual write reaches the register port in the cycle its OKAY response is taken.
  assign reg_wr_valid_o  = (wr_pending && !wr_is_fwd && b_free && !regs_in_rst) ||
      (fwd_done && fwd_owner_wr_q && wr_is_dual && !csr_rsp_i.error);
  assign reg_wr_addr_o = aw_addr;
  assign reg_wr_data_o = w_payload[31:0];
  assign reg_wr_strb_o = w_payload[35:32];
  assign reg_rd_addr_o = ar_addr;

  // ---------------------------------------------------------------------------------------------
  // Forwarding over the CSR crossing: one request outstanding
  // ---------------------------------------------------------------------------------------------
  assign fwd_pick_wr = wr_fwd && (!rd_fwd || !fwd_last_wr_q);
  assign fwd_start = (fwd_state_q == FWD_IDLE) && (wr_fwd || rd_fwd);
  assign csr_rsp_ready_o = (fwd_state_q == FWD_RSP) && !regs_in_rst &&
      (fwd_owner_wr_q ? b_free : r_free);
  assign fwd_done = csr_rsp_valid_i && csr_rsp_ready_o;

  // A register reset abandons the outstanding request: the crossing is reset with the
  // registers, so its response never comes; the owner path answers SLVERR (wr_cut, rd_cut).
  always_comb begin
    fwd_state_d = fwd_state_q;
    unique case (fwd_state_q)
      FWD_IDLE: if (fwd_start) fwd_state_d = FWD_REQ;
      FWD_REQ:  if (csr_req_valid_o && csr_req_ready_i) fwd_state_d = FWD_RSP;
      FWD_RSP:  if (fwd_done) fwd_state_d = FWD_IDLE;
      default:  fwd_state_d = FWD_IDLE;
    endcase
    if (regs_in_rst) begin
      fwd_state_d = FWD_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_state_q    <= FWD_IDLE;
      fwd_owner_wr_q <= 1'b0;
      fwd_last_wr_q  <= 1'b0;
    end else begin
      fwd_state_q <= fwd_state_d;
      if (fwd_start) begin
        fwd_owner_wr_q <= fwd_pick_wr;
        fwd_last_wr_q  <= fwd_pick_wr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_start) begin
      csr_req_q.addr  <= fwd_pick_wr ? aw_addr : ar_addr;
      csr_req_q.write <= fwd_pick_wr;
      csr_req_q.wdata <= fwd_pick_wr ? w_payload[31:0] : '0;
      csr_req_q.wstrb <= fwd_pick_wr ? w_payload[35:32] : '0;
    end
  end

  assign csr_req_valid_o = (fwd_state_q == FWD_REQ) && !regs_in_rst;
  assign csr_req_o       = csr_req_q;

  // ---------------------------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------------------------
  assign aw_pop          = wr_local || wr_cut || (fwd_done && fwd_owner_wr_q);
  assign w_pop           = aw_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (aw_pop) begin
      b_valid_q <= 1'b1;
      if (wr_cut) begin
        b_resp_q <= AXI_RESP_SLVERR;
      end else if (wr_local) begin
        b_resp_q <= reg_wr_err_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        b_resp_q <= (csr_rsp_i.error || (wr_is_dual && reg_wr_err_i)) ? AXI_RESP_SLVERR :
            AXI_RESP_OKAY;
      end
    end else if (s_axil_bready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // ---------------------------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------------------------
  assign ar_pop = rd_local || rd_cut || (fwd_done && !fwd_owner_wr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= AXI_RESP_OKAY;
    end else if (ar_pop) begin
      r_valid_q <= 1'b1;
      if (rd_cut) begin
        r_resp_q <= AXI_RESP_SLVERR;
      end else if (rd_local) begin
        r_resp_q <= reg_rd_err_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        r_resp_q <= csr_rsp_i.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end else if (s_axil_rready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_pop) begin
      r_data_q <= rd_cut ? '0 : (rd_local ? reg_rd_data_i : csr_rsp_i.rdata);
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

endmodule
