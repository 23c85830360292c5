// hce_ctx_chk: checker of the context store and of its requesters (concurrent SVA).
// Function : per port: a stalled request is held with a stable word, ops are READ, WRITE or
//            INVAL, slots exist; exactly one response per READ taken, 3 cycles after it was
//            taken (so the response count equals the READs taken, in order); a WRITE taken only
//            for a slot the sweep after reset has zeroed. Store: read and write grants one-hot
//            or zero, never a read and a write of one RAM address in one cycle, invalidation
//            reports name an existing slot. Cover points: a save and a restore read taken before
//            the sweep after reset has ended (UC2_CTX_EARLY).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_ctx_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 4,
    parameter  int unsigned NUM_CONTEXTS = 64,
    parameter  int unsigned RAM_ADDR_W   = 12,
    localparam int unsigned REQ_W        = $bits(hce_ctx_req_t)
) (
    input logic                            clk_i,          // eclk
    input logic                            rst_ni,         // reset, active low
    input logic         [   NUM_CORES-1:0] req_valid_i,    // request offered
    input logic         [   NUM_CORES-1:0] req_ready_i,    // request taken
    input hce_ctx_req_t [   NUM_CORES-1:0] req_i,          // request word
    input logic         [   NUM_CORES-1:0] rsp_valid_i,    // READ response
    input logic                            init_done_i,    // RAM initialized
    input logic         [NUM_CONTEXTS-1:0] clean_i,        // slot swept since reset
    input logic         [   NUM_CORES-1:0] rd_gnt_i,       // read-port grant
    input logic         [   NUM_CORES-1:0] wr_gnt_i,       // write-port grant
    input logic                            ram_rd_en_i,    // RAM read
    input logic         [  RAM_ADDR_W-1:0] ram_rd_addr_i,  // its address
    input logic                            ram_wr_en_i,    // RAM write
    input logic         [  RAM_ADDR_W-1:0] ram_wr_addr_i,  // its address
    input logic                            inval_valid_i,  // invalidation report
    input logic         [  CTX_SLOT_W-1:0] inval_slot_i    // its slot
);

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_port
    logic [2:0] rd_sr_q;

    hce_hs_chk #(
        .WIDTH(REQ_W)
    ) u_req_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(req_valid_i[c]),
        .ready_i(req_ready_i[c]),
        .data_i (req_i[c])
    );

    // READs taken on this port, shifted by the response latency.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_sr_q <= '0;
      end else begin
        rd_sr_q <= {rd_sr_q[1:0], req_valid_i[c] & req_ready_i[c] & (req_i[c].op == CTX_OP_READ)};
      end
    end

    a_op_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] |-> req_i[c].op inside {CTX_OP_READ, CTX_OP_WRITE, CTX_OP_INVAL})
    else $error("hce_ctx_chk: port %0d offers an undefined op", c);

    a_slot_exists :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] |-> int'(req_i[c].slot) < int'(NUM_CONTEXTS))
    else $error("hce_ctx_chk: port %0d offers slot %0d", c, req_i[c].slot);

    a_rsp_per_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i[c] == rd_sr_q[2])
    else $error("hce_ctx_chk: port %0d response not 3 cycles after its READ", c);
  end

  localparam int unsigned SlotIdxW = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_wr_clean
    a_write_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && req_ready_i[c] && (req_i[c].op == CTX_OP_WRITE) &&
        (int'(req_i[c].slot) < int'(NUM_CONTEXTS)) |-> clean_i[SlotIdxW'(req_i[c].slot)])
    else $error("hce_ctx_chk: port %0d WRITE taken before its slot was swept", c);
  end

  a_init_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_i |-> (&clean_i))
  else $error("hce_ctx_chk: initialization reported done with a slot not swept");

  a_rd_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt_i))
  else $error("hce_ctx_chk: read grant not one-hot");

  a_wr_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_gnt_i))
  else $error("hce_ctx_chk: write grant not one-hot");

  a_ram_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_rd_en_i && ram_wr_en_i |-> ram_rd_addr_i != ram_wr_addr_i)
  else $error("hce_ctx_chk: RAM read and write of one address in one cycle");

  a_inval_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inval_valid_i |-> int'(inval_slot_i) < int'(NUM_CONTEXTS))
  else $error("hce_ctx_chk: invalidation report of slot %0d", inval_slot_i);

  // Cover points (make coverage, --coverage-user), UC2_CTX_EARLY: a save completed (its WRITE
  // with set_valid taken) and a READ of a swept slot taken, both before the sweep has ended.
  logic cov_early_save;
  logic cov_early_read;
  always_comb begin
    cov_early_save = 1'b0;
    cov_early_read = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cov_early_save = cov_early_save || (req_valid_i[c] && req_ready_i[c] &&
                                          req_i[c].op == CTX_OP_WRITE && req_i[c].set_valid);
      cov_early_read = cov_early_read || (req_valid_i[c] && req_ready_i[c] &&
                                          req_i[c].op == CTX_OP_READ &&
                                          (int'(req_i[c].slot) < int'(NUM_CONTEXTS)) &&
                                          clean_i[SlotIdxW'(req_i[c].slot)]);
    end
  end

  UC2_CTX_EARLY__SAVE :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i && cov_early_save);

  UC2_CTX_EARLY__RESTORE :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i && cov_early_read);

endmodule
