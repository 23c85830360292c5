// hce_cts_tree_rd: leaf and spill-fill read scheduler of the tree sequencer.
// Function : issues one read per leaf (node_len bytes at src_addr + j * node_len, an address
//            accumulator) through the lane's sequencer, up to LEAF_AHEAD leaves ahead of the
//            stack, each into a node-stack slot reserved when the read is issued, so every
//            returned word is taken at once; a fill request of the stack controller (spill
//            read, its own slot) goes first. The lane's words are routed in command order:
//            the template (the sequencer job's own segment) to the template buffer, then each
//            command's words to its slot, word by word. Completed leaves are handed to the
//            stack controller in leaf order.
// Latency  : a command loads the command register in the cycle it is decided; a word is
//            written to the node stack in the cycle it arrives.
// Handshake: cts_seq_cmd valid/ready from the command register; the word stream is always
//            taken (words of no job are dropped). fill_req_i is held until fill_ack_o.
//            A kill drops the command offered, stops issuing and drops the words that follow;
//            a start (only while idle) in the cycle of a kill starts the next job.
module hce_cts_tree_rd
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned NODE_WORDS = 8,
    parameter int unsigned TMPL_WORDS = 32,
    parameter int unsigned LEAF_AHEAD = 4,
    localparam int unsigned SLOT_W = $clog2(STACK_ENTRIES),
    localparam int unsigned WIDX_W = $clog2(NODE_WORDS),
    localparam int unsigned RAM_ADDR_W = SLOT_W + WIDX_W,
    localparam int unsigned TIDX_W = $clog2(TMPL_WORDS),
    localparam int unsigned LEAF_W = $clog2(TREE_LEAVES_MAX + 1)
) (
    input  logic                            clk_i,         // eclk
    input  logic                            rst_ni,        // async reset, active low
    // Job
    input  logic                            start_i,       // job start
    input  logic                            kill_i,        // job dropped
    input  logic                            en_i,          // leaf reads may issue
    input  logic           [    ADDR_W-1:0] src_addr_i,    // leaf 0
    input  logic           [           7:0] node_len_i,    // leaf bytes
    input  logic           [    LEAF_W-1:0] leaf_count_i,  // leaves
    output logic                            busy_o,        // command, queue or word pending
    // Slot reservation for a leaf
    output logic                            alloc_req_o,   // a leaf read is due
    input  logic                            alloc_gnt_i,   // slot reserved this cycle
    input  logic           [    SLOT_W-1:0] alloc_slot_i,  // the slot
    // Spill fill of the stack controller
    input  logic                            fill_req_i,    // fill read wanted
    input  logic           [    ADDR_W-1:0] fill_addr_i,   // scratch address of the entry
    input  logic           [           7:0] fill_seq_i,    // spill sequence of its burst
    input  logic           [    SLOT_W-1:0] fill_slot_i,   // slot it fills
    output logic                            fill_ack_o,    // fill command loaded
    output logic                            fill_done_o,   // pulse: fill words written
    // Read commands through the sequencer
    output logic                            cmd_valid_o,   // command offered
    input  logic                            cmd_ready_i,   // command taken
    output hce_cts_rd_t                     cmd_o,         // command
    // Word stream of the lane
    input  logic                            seq_valid_i,   // word (always taken)
    input  hce_byte_word_t                  seq_word_i,    // word
    // Template buffer writes
    output logic                            tmpl_wr_o,     // template word
    output logic           [    TIDX_W-1:0] tmpl_idx_o,    // its index
    output logic           [    WORD_W-1:0] tmpl_data_o,   // its bytes
    output logic                            tmpl_done_o,   // template complete
    // Node-stack writes (write port A)
    output logic                            wr_en_o,       // write
    output logic           [RAM_ADDR_W-1:0] wr_addr_o,     // word address
    output logic           [    WORD_W-1:0] wr_data_o,     // word
    // Leaves to the stack controller, in leaf order
    output logic                            leaf_ready_o,  // the next leaf is in its slot
    output logic           [    SLOT_W-1:0] leaf_slot_o,   // its slot
    input  logic                            leaf_pop_i     // it is pushed
);

  localparam int unsigned ORDER_DEPTH = LEAF_AHEAD + 1;  // leaves ahead plus one fill
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned LSLOT_CNT_W = $clog2(LEAF_AHEAD + 1);
  localparam int unsigned AHEAD_W = $clog2(LEAF_AHEAD + 1);

  if (LEAF_AHEAD < 1 || LEAF_AHEAD > 8) begin : gen_err_ahead
    $error("hce_cts_tree_rd: LEAF_AHEAD must be 1 to 8");
  end

  logic active_q;
  logic [LEAF_W-1:0] issued_q;
  logic [ADDR_W-1:0] leaf_addr_q;
  logic [AHEAD_W-1:0] ahead_q;
  logic [AHEAD_W-1:0] ahead_d;
  logic [AHEAD_W-1:0] done_cnt_q;
  logic [AHEAD_W-1:0] done_cnt_d;
  logic cmd_valid_q;
  hce_cts_rd_t cmd_q;
  logic cmd_free;
  logic fill_load;
  logic leaf_load;
  logic leaf_due;
  // Return order
  logic ord_in_valid;
  logic [SLOT_W:0] ord_in_data;
  logic ord_out_valid;
  logic ord_out_ready;
  logic [SLOT_W:0] ord_out_data;
  logic [ORDER_CNT_W-1:0] ord_count;
  logic ls_out_valid;
  logic ls_out_ready;
  logic [LSLOT_CNT_W-1:0] ls_count;
  // Word routing
  logic tmpl_done_q;
  logic [TIDX_W:0] tmpl_idx_q;
  logic [WIDX_W-1:0] w_q;
  logic word_tmpl;
  logic word_node;
  logic word_end;

  // ---------------------------------------------------------------------------------------------
  // Command register: the fill first, then the next leaf while a slot is free and fewer than
  // LEAF_AHEAD leaves wait for their push
  // ---------------------------------------------------------------------------------------------
  assign cmd_free = ~cmd_valid_q | cmd_ready_i;
  assign fill_load = active_q & fill_req_i & cmd_free;
  assign leaf_due    = active_q & en_i & (issued_q != leaf_count_i) &
      (ahead_q != AHEAD_W'(LEAF_AHEAD)) & ~fill_req_i;
  assign alloc_req_o = leaf_due & cmd_free;
  assign leaf_load = alloc_req_o & alloc_gnt_i;
  assign fill_ack_o = fill_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (kill_i) begin
      cmd_valid_q <= 1'b0;
    end else if (fill_load || leaf_load) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_load) begin
      cmd_q.addr      <= fill_addr_i;
      cmd_q.len       <= LEN_W'(node_len_i);
      cmd_q.spill     <= 1'b1;
      cmd_q.spill_seq <= fill_seq_i;
    end else if (leaf_load) begin
      cmd_q.addr      <= leaf_addr_q;
      cmd_q.len       <= LEN_W'(node_len_i);
      cmd_q.spill     <= 1'b0;
      cmd_q.spill_seq <= '0;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      issued_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      issued_q <= '0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (leaf_load) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  // Leaf address accumulator: one adder, no multiply.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      leaf_addr_q <= src_addr_i;
    end else if (leaf_load) begin
      leaf_addr_q <= leaf_addr_q + ADDR_W'(node_len_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Return order of the issued commands and the slots of leaves not yet pushed
  // ---------------------------------------------------------------------------------------------
  assign ord_in_valid = fill_load | leaf_load;
  assign ord_in_data  = fill_load ? {1'b1, fill_slot_i} : {1'b0, alloc_slot_i};

  hce_sync_fifo #(
      .WIDTH(SLOT_W + 1),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ord_in_valid),
      .in_ready_o (),
      .in_data_i  (ord_in_data),
      .out_valid_o(ord_out_valid),
      .out_ready_i(ord_out_ready),
      .out_data_o (ord_out_data),
      .count_o    (ord_count)
  );

  hce_sync_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(LEAF_AHEAD)
  ) u_leaf_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (leaf_load),
      .in_ready_o (),
      .in_data_i  (alloc_slot_i),
      .out_valid_o(ls_out_valid),
      .out_ready_i(ls_out_ready),
      .out_data_o (leaf_slot_o),
      .count_o    (ls_count)
  );

  // After a kill both queues are emptied here (nothing of the job is pushed any more).
  assign ls_out_ready = leaf_pop_i | ~active_q;

  always_comb begin
    ahead_d = ahead_q;
    if (leaf_load) begin
      ahead_d = ahead_d + 1'b1;
    end
    if (leaf_pop_i) begin
      ahead_d = ahead_d - 1'b1;
    end
  end

  always_comb begin
    done_cnt_d = done_cnt_q;
    if (word_end && !ord_out_data[SLOT_W]) begin
      done_cnt_d = done_cnt_d + 1'b1;
    end
    if (leaf_pop_i) begin
      done_cnt_d = done_cnt_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q    <= '0;
      done_cnt_q <= '0;
    end else if (start_i || kill_i) begin
      ahead_q    <= '0;
      done_cnt_q <= '0;
    end else begin
      ahead_q    <= ahead_d;
      done_cnt_q <= done_cnt_d;
    end
  end

  assign leaf_ready_o = active_q & (done_cnt_q != '0) & ls_out_valid;

  // ---------------------------------------------------------------------------------------------
  // Word routing: template first, then the head command's slot
  // ---------------------------------------------------------------------------------------------
  assign word_tmpl = active_q & seq_valid_i & ~tmpl_done_q;
  assign word_node = active_q & seq_valid_i & tmpl_done_q & ord_out_valid;
  assign word_end = word_node & seq_word_i.last;
  assign ord_out_ready = word_end | ~active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmpl_done_q <= 1'b0;
      tmpl_idx_q  <= '0;
      w_q         <= '0;
    end else if (start_i) begin
      tmpl_done_q <= 1'b0;
      tmpl_idx_q  <= '0;
      w_q         <= '0;
    end else begin
      if (word_tmpl) begin
        tmpl_idx_q <= tmpl_idx_q + 1'b1;
        if (seq_word_i.last) begin
          tmpl_done_q <= 1'b1;
        end
      end
      if (word_node) begin
        w_q <= seq_word_i.last ? '0 : w_q + 1'b1;
      end
    end
  end

  assign tmpl_wr_o   = word_tmpl & ~tmpl_idx_q[TIDX_W];
  assign tmpl_idx_o  = tmpl_idx_q[TIDX_W-1:0];
  assign tmpl_data_o = seq_word_i.data;
  assign tmpl_done_o = tmpl_done_q;

  assign wr_en_o     = word_node;
  assign wr_addr_o   = {ord_out_data[SLOT_W-1:0], w_q};
  assign wr_data_o   = seq_word_i.data;
  assign fill_done_o = word_end & ord_out_data[SLOT_W];

  assign busy_o      = cmd_valid_q | (ord_count != '0) | (ls_count != '0);

endmodule
