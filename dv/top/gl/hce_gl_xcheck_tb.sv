// hce_gl_xcheck_tb: reset check of the gate-level Secure-boot netlist from unknown state (Icarus).
// Function : every flop of the netlist starts unknown. Both resets are held low for RESET_CYCLES
//            aclk cycles with every other input at a known idle value, then released together.
//            From BOUND aclk cycles after the release until BOUND + HOLD cycles, every control
//            output (every AXI, AXI4-Lite and AXI4-Stream valid and ready, the key port's
//            ready, the interrupts) must be known; the check prints each output it checked and calls
//            $fatal on any unknown bit.
// Latency  : RESET_CYCLES + BOUND + HOLD aclk cycles.
// Handshake: none (all inputs idle).
`timescale 1ns / 1ps
module hce_gl_xcheck_tb #(
    parameter int unsigned NUM_QUEUES   = 2,
    parameter int unsigned RESET_CYCLES = 16,
    parameter int unsigned BOUND        = 32,
    parameter int unsigned HOLD         = 64
);

  logic aclk = 1'b0;
  logic eclk = 1'b0;
  logic aresetn = 1'b0;
  logic eresetn = 1'b0;
  always #5.0 aclk = ~aclk;
  always #6.25 eclk = ~eclk;

  // Control outputs under check.
  wire m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire key_ready_o, irq_err_o;
  wire s_axis_tready, m_axis_tvalid;
  wire [NUM_QUEUES-1:0] irq_cq_o;
  // Other outputs: not checked (data and address fields are don't-care while not valid).
  wire [255:0] m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst;
  wire [255:0] m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos;
  wire [255:0] m_axi_wdata, m_axi_wstrb, m_axi_wlast;
  wire [255:0] m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst;
  wire [255:0] m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos;
  wire [255:0] s_axil_bresp, s_axil_rdata, s_axil_rresp;
  wire [255:0] m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser;
  // Inputs: idle and known.
  logic [255:0] zero = '0;

  hce_top u_dut (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .eclk          (eclk),
      .eresetn       (eresetn),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (zero),
      .m_axi_bresp   (zero),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     (zero),
      .m_axi_rdata   (zero),
      .m_axi_rresp   (zero),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .s_axil_awaddr (zero),
      .s_axil_awprot (zero),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (zero),
      .s_axil_wstrb  (zero),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_araddr (zero),
      .s_axil_arprot (zero),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .key_valid_i   (1'b0),
      .key_ready_o   (key_ready_o),
      .key_slot_i    (zero),
      .key_data_i    (zero),
      .key_len_i     (zero),
      .key_policy_i  (zero),
      .key_zeroize_i (1'b0),
      .irq_cq_o      (irq_cq_o),
      .irq_err_o     (irq_err_o),
      .inj_en_i      (1'b1),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (zero),
      .s_axis_tkeep  (zero),
      .s_axis_tlast  (1'b0),
      .s_axis_tid    (zero),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b1),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser)
  );

  localparam int unsigned NumChecked = 14 + NUM_QUEUES;
  string names[NumChecked];
  logic [NumChecked-1:0] values;
  int unsigned bad[NumChecked];

  assign values = {
    m_axis_tvalid,
    s_axis_tready,
    irq_cq_o,
    irq_err_o,
    key_ready_o,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid
  };

  initial begin
    int unsigned errors;
    names[0]  = "m_axi_awvalid";
    names[1]  = "m_axi_wvalid";
    names[2]  = "m_axi_bready";
    names[3]  = "m_axi_arvalid";
    names[4]  = "m_axi_rready";
    names[5]  = "s_axil_awready";
    names[6]  = "s_axil_wready";
    names[7]  = "s_axil_bvalid";
    names[8]  = "s_axil_arready";
    names[9]  = "s_axil_rvalid";
    names[10] = "key_ready_o";
    names[11] = "irq_err_o";
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      names[12+q] = $sformatf("irq_cq_o[%0d]", q);
    end
    names[12+NUM_QUEUES] = "s_axis_tready";
    names[13+NUM_QUEUES] = "m_axis_tvalid";
    for (int unsigned i = 0; i < NumChecked; i++) begin
      bad[i] = 0;
    end
    repeat (RESET_CYCLES) @(posedge aclk);
    // Evidence that the netlist started unknown: datapath outputs without reset stay unknown.
    begin
      int unsigned unknown;
      unknown = 0;
      for (int unsigned b = 0; b < 64; b++) begin
        if (m_axi_wdata[b] !== 1'b0 && m_axi_wdata[b] !== 1'b1) begin
          unknown++;
        end
      end
      $display("gl-xcheck: at the release, %0d of the 64 m_axi_wdata bits are unknown", unknown);
    end
    #1;
    aresetn = 1'b1;
    eresetn = 1'b1;
    repeat (BOUND) @(posedge aclk);
    repeat (HOLD) begin
      @(negedge aclk);
      for (int unsigned i = 0; i < NumChecked; i++) begin
        if (values[i] !== 1'b0 && values[i] !== 1'b1) begin
          bad[i]++;
        end
      end
    end
    errors = 0;
    $display("gl-xcheck: %0d control outputs checked from %0d to %0d aclk cycles after release",
             NumChecked, BOUND, BOUND + HOLD);
    for (int unsigned i = 0; i < NumChecked; i++) begin
      string state;
      state = "known";
      if (bad[i] != 0) begin
        state = $sformatf("UNKNOWN in %0d cycles", bad[i]);
        errors++;
      end
      $display("gl-xcheck:   %-16s %s (last value %b)", names[i], state, values[i]);
    end
    if (errors != 0) begin
      $fatal(1, "gl-xcheck: FAIL, %0d control outputs unknown after reset", errors);
    end
    $display("gl-xcheck: PASS");
    $finish;
  end

endmodule
