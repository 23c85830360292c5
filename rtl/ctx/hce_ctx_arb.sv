// hce_ctx_arb: request arbitration of the context store.
// Function : READs of all cluster ports compete round-robin for the RAM's read port and WRITEs
//            for its write port, independently and word by word; INVAL needs no RAM cycle and
//            is always taken (so is an undefined op, which is dropped). The winners and every
//            taken INVAL are registered into the RAM-cycle stage (s1). A slot at or above
//            NUM_CONTEXTS is flagged (read: answered without a RAM access; write and INVAL:
//            dropped) so that no request reaches another slot's words.
// Latency  : request taken in cycle t (valid && ready), its RAM cycle is t + 1.
// Handshake: req_ready_o[c] is the grant of the port's op: it depends combinationally on
//            req_valid_i and req_i.op of every port (and en_i, wr_ok_i), on nothing else;
//            requesters must not make req_valid_i depend on req_ready_o. No request is taken
//            while en_i is low, and no WRITE of a port whose wr_ok_i is low. A request taken is
//            never held back after it was taken: reads and writes reach the RAM in the cycle
//            after they are taken.
module hce_ctx_arb
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 4,
    parameter  int unsigned NUM_CONTEXTS = 64,
    localparam int unsigned PORT_W       = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // async reset, active low
    input logic en_i,  // the store takes requests
    input logic [NUM_CORES-1:0] wr_ok_i,  // the port's WRITE may be taken (slot swept)
    // Cluster request ports
    input logic [NUM_CORES-1:0] req_valid_i,  // request offered
    output logic [NUM_CORES-1:0] req_ready_o,  // request taken
    input hce_ctx_req_t [NUM_CORES-1:0] req_i,  // request word
    // Read command of the RAM cycle (s1)
    output logic rd_valid_s1_o,  // a READ is in s1
    output logic [PORT_W-1:0] rd_port_s1_o,  // its port
    output logic rd_range_s1_o,  // its slot exists
    output logic [CTX_SLOT_W-1:0] rd_slot_s1_o,  // its slot
    output logic [CTX_WIDX_W-1:0] rd_widx_s1_o,  // its word index
    // Write command of the RAM cycle (s1), slot in range
    output logic wr_valid_s1_o,  // a WRITE is in s1
    output logic [CTX_SLOT_W-1:0] wr_slot_s1_o,  // its slot
    output logic [CTX_WIDX_W-1:0] wr_widx_s1_o,  // its word index
    output logic wr_set_s1_o,  // its set_valid
    output logic [WORD_W-1:0] wr_data_s1_o,  // its data
    // INVALs taken in the previous cycle (s1), slot in range
    output logic [NUM_CORES-1:0] inv_valid_s1_o,  // per port
    output logic [NUM_CORES-1:0][CTX_SLOT_W-1:0] inv_slot_s1_o  // per port
);

  if (NUM_CORES < 1 || NUM_CORES > 4) begin : gen_err_cores
    $error("hce_ctx_arb: NUM_CORES must be 1 to 4");
  end
  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > (1 << CTX_SLOT_W)) begin : gen_err_contexts
    $error("hce_ctx_arb: NUM_CONTEXTS must be 1 to 64");
  end

  logic         [ NUM_CORES-1:0]                 is_rd;
  logic         [ NUM_CORES-1:0]                 is_wr;
  logic         [ NUM_CORES-1:0]                 is_inv;
  logic         [ NUM_CORES-1:0]                 in_range;
  logic         [ NUM_CORES-1:0]                 rd_req;
  logic         [ NUM_CORES-1:0]                 wr_req;
  logic         [ NUM_CORES-1:0]                 rd_gnt;
  logic         [ NUM_CORES-1:0]                 wr_gnt;
  logic         [    PORT_W-1:0]                 rd_gnt_idx;
  hce_ctx_req_t                                  rd_sel;
  hce_ctx_req_t                                  wr_sel;
  logic         [ NUM_CORES-1:0]                 inv_take;

  logic                                          rd_valid_q;
  logic         [    PORT_W-1:0]                 rd_port_q;
  logic                                          rd_range_q;
  logic         [CTX_SLOT_W-1:0]                 rd_slot_q;
  logic         [CTX_WIDX_W-1:0]                 rd_widx_q;
  logic                                          wr_valid_q;
  logic         [CTX_SLOT_W-1:0]                 wr_slot_q;
  logic         [CTX_WIDX_W-1:0]                 wr_widx_q;
  logic                                          wr_set_q;
  logic         [    WORD_W-1:0]                 wr_data_q;
  logic         [ NUM_CORES-1:0]                 inv_valid_q;
  logic         [ NUM_CORES-1:0][CTX_SLOT_W-1:0] inv_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Decode and grants
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      is_rd[c]    = (req_i[c].op == CTX_OP_READ);
      is_wr[c]    = (req_i[c].op == CTX_OP_WRITE);
      is_inv[c]   = (req_i[c].op == CTX_OP_INVAL);
      in_range[c] = (int'(req_i[c].slot) < int'(NUM_CONTEXTS));
    end
  end

  assign rd_req = {NUM_CORES{en_i}} & req_valid_i & is_rd;
  assign wr_req = {NUM_CORES{en_i}} & req_valid_i & is_wr & wr_ok_i;

  hce_rr_arb #(
      .N(NUM_CORES)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req),
      .accept_i (1'b1),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_gnt_idx)
  );

  hce_rr_arb #(
      .N(NUM_CORES)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req),
      .accept_i (1'b1),
      .gnt_o    (wr_gnt),
      .gnt_idx_o()
  );

  // INVAL and undefined ops take no RAM port.
  assign inv_take    = {NUM_CORES{en_i}} & req_valid_i & ~is_rd & ~is_wr;
  assign req_ready_o = rd_gnt | wr_gnt | ({NUM_CORES{en_i}} & ~is_rd & ~is_wr);

  // One-hot selects of the granted request words (AND-OR).
  always_comb begin
    rd_sel = '0;
    wr_sel = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      rd_sel |= rd_gnt[c] ? req_i[c] : '0;
      wr_sel |= wr_gnt[c] ? req_i[c] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // s1 registers: the RAM cycle of the requests taken in the previous cycle
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      wr_valid_q  <= 1'b0;
      inv_valid_q <= '0;
    end else begin
      rd_valid_q  <= |rd_gnt;
      wr_valid_q  <= |(wr_gnt & in_range);
      inv_valid_q <= inv_take & is_inv & in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rd_gnt) begin
      rd_port_q  <= rd_gnt_idx;
      rd_range_q <= |(rd_gnt & in_range);
      rd_slot_q  <= rd_sel.slot;
      rd_widx_q  <= rd_sel.widx;
    end
    if (|wr_gnt) begin
      wr_slot_q <= wr_sel.slot;
      wr_widx_q <= wr_sel.widx;
      wr_set_q  <= wr_sel.set_valid;
      wr_data_q <= wr_sel.wdata;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (inv_take[c]) begin
        inv_slot_q[c] <= req_i[c].slot;
      end
    end
  end

  assign rd_valid_s1_o  = rd_valid_q;
  assign rd_port_s1_o   = rd_port_q;
  assign rd_range_s1_o  = rd_range_q;
  assign rd_slot_s1_o   = rd_slot_q;
  assign rd_widx_s1_o   = rd_widx_q;
  assign wr_valid_s1_o  = wr_valid_q;
  assign wr_slot_s1_o   = wr_slot_q;
  assign wr_widx_s1_o   = wr_widx_q;
  assign wr_set_s1_o    = wr_set_q;
  assign wr_data_s1_o   = wr_data_q;
  assign inv_valid_s1_o = inv_valid_q;
  assign inv_slot_s1_o  = inv_slot_q;

endmodule
