// hce_scrub_ctl_formal: SymbiYosys wrapper of hce_scrub_ctl (immediate assertions only).
// Function : a whole RAM model (DEPTH 4 words of 2 bits) written by free user writes and by
//            the controller's granted writes; results RSP_LAT cycles after each scrub grant (the
//            word held at the read) and each free user read, with free corr / uncorr flags;
//            the owner rules assumed (grants only to offers, no write-back with a user write,
//            no scrub read of the word written in the same cycle); reset in the first cycle
//            and at any later time. Properties: a write-back (after the initialization) writes
//            exactly the word the RAM holds, so it never brings back stale data; the
//            initialization writes zero to the addresses in order; no scrub read during it;
//            the write-back queue never overflows; the free live bit given with each grant
//            comes out with its result (rsp_scrub_o, rsp_live_o); a result whose word was not
//            live queues no write-back and is neither held nor reported; two reports are never
//            due beside a waiting one (the held find is empty while one waits); held and
//            job-seen addresses in range. Invariants on the reads in flight and the queue
//            entries make the proof inductive.
// Latency  : none (properties only).
// Handshake: none.
module hce_scrub_ctl_formal
  import hce_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned DATA_W = 2,
    parameter int unsigned RSP_LAT = 2,
    localparam int unsigned RAM_ADDR_W = $clog2(DEPTH)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  enable_i,
    input logic [           1:0] interval_i,
    input logic                  rd_gnt_i,
    input logic                  wb_gnt_i,
    input logic                  corr_i,
    input logic                  uncorr_i,
    input logic                  live_i,
    input logic                  usr_rd_en_i,
    input logic [RAM_ADDR_W-1:0] usr_rd_addr_i,
    input logic                  usr_wr_en_i,
    input logic [RAM_ADDR_W-1:0] usr_wr_addr_i,
    input logic [    DATA_W-1:0] usr_wr_data_i
);

  localparam int unsigned WB_N = RSP_LAT + 1;

  hce_scrub_ctrl_t                  ctrl;
  logic                             init_done;
  logic                             rd_req;
  logic            [RAM_ADDR_W-1:0] rd_addr;
  logic                             wb_req;
  logic            [RAM_ADDR_W-1:0] wb_addr;
  logic            [    DATA_W-1:0] wb_data;
  logic                             fixed;
  logic                             uncorr;
  logic            [RAM_ADDR_W-1:0] uncorr_addr;
  logic                             init_q = 1'b1;
  logic            [    DATA_W-1:0] mem_q         [  DEPTH];
  logic            [   RSP_LAT-1:0] env_v_q;
  logic            [RAM_ADDR_W-1:0] env_addr_q    [RSP_LAT];
  logic            [    DATA_W-1:0] env_data_q    [RSP_LAT];
  logic            [RAM_ADDR_W-1:0] init_addr_q;
  logic            [   RSP_LAT-1:0] env_live_q;
  logic            [   RSP_LAT-1:0] envu_v_q;
  logic                             rsp_scrub;
  logic                             rsp_live;

  assign ctrl.enable   = enable_i;
  assign ctrl.interval = 16'(interval_i);

  hce_scrub_ctl #(
      .DEPTH  (DEPTH),
      .DATA_W (DATA_W),
      .RSP_LAT(RSP_LAT),
      .INIT   (1'b1)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl),
      .init_done_o  (init_done),
      .rd_req_o     (rd_req),
      .rd_addr_o    (rd_addr),
      .rd_gnt_i     (rd_gnt_i),
      .rd_live_i    (live_i),
      .rsp_valid_i  (env_v_q[RSP_LAT-1] | envu_v_q[RSP_LAT-1]),
      .rsp_data_i   (env_data_q[RSP_LAT-1]),
      .rsp_corr_i   (corr_i),
      .rsp_uncorr_i (uncorr_i),
      .rsp_scrub_o  (rsp_scrub),
      .rsp_live_o   (rsp_live),
      .usr_rd_en_i  (usr_rd_en_i),
      .usr_rd_addr_i(usr_rd_addr_i),
      .usr_wr_en_i  (usr_wr_en_i),
      .usr_wr_addr_i(usr_wr_addr_i),
      .wb_req_o     (wb_req),
      .wb_addr_o    (wb_addr),
      .wb_data_o    (wb_data),
      .wb_gnt_i     (wb_gnt_i),
      .fixed_o      (fixed),
      .uncorr_o     (uncorr),
      .uncorr_addr_o(uncorr_addr)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Environment: reset first; the owner's rules.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (!rd_gnt_i || rd_req);
    assume (!wb_gnt_i || (wb_req && !usr_wr_en_i));
    assume (!(rd_gnt_i && usr_wr_en_i && usr_wr_addr_i == rd_addr));
    assume (!(corr_i && uncorr_i));
    assume (!(usr_rd_en_i && rd_gnt_i));
  end

  // The RAM (contents survive a reset of the controller, as a RAM does) and the read results.
  always_ff @(posedge clk_i) begin
    if (usr_wr_en_i) begin
      mem_q[usr_wr_addr_i] <= usr_wr_data_i;
    end else if (wb_gnt_i) begin
      mem_q[wb_addr] <= wb_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_v_q  <= '0;
      envu_v_q <= '0;
    end else begin
      env_v_q  <= RSP_LAT'({env_v_q, rd_gnt_i});
      envu_v_q <= RSP_LAT'({envu_v_q, usr_rd_en_i});
    end
  end

  always_ff @(posedge clk_i) begin
    env_live_q    <= RSP_LAT'({env_live_q, live_i});
    env_addr_q[0] <= rd_addr;
    env_data_q[0] <= mem_q[rd_addr];
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      env_addr_q[k] <= env_addr_q[k-1];
      env_data_q[k] <= env_data_q[k-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
    end else if (!init_done && wb_gnt_i) begin
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // Properties.
      if (wb_gnt_i && init_done) begin
        assert (wb_data == mem_q[wb_addr]);
      end
      if (!init_done) begin
        assert (!rd_req);
        assert (wb_req && wb_data == '0 && wb_addr == init_addr_q);
      end
      assert (32'(u_dut.wb_cnt_q) <= WB_N);
      assert (32'(u_dut.busy) <= WB_N);
      // Invariants: reads in flight match the environment's, live ones carry current data.
      assert (env_v_q == u_dut.fl_vld_q);
      for (int unsigned k = 0; k < RSP_LAT; k++) begin
        if (env_v_q[k]) begin
          assert (env_addr_q[k] == u_dut.fl_addr_q[k]);
          if (!u_dut.fl_stale_q[k]) begin
            assert (env_data_q[k] == mem_q[env_addr_q[k]]);
          end
        end
      end
      // Queue: pointers in range and apart by the count; live entries hold current data;
      // slots outside the occupied range are not live.
      assert (32'(u_dut.wb_rd_q) < WB_N && 32'(u_dut.wb_wr_q) < WB_N);
      assert ((32'(u_dut.wb_rd_q) + 32'(u_dut.wb_cnt_q)) % WB_N == 32'(u_dut.wb_wr_q));
      for (int unsigned i = 0; i < WB_N; i++) begin
        if (u_dut.wb_vld_q[i]) begin
          assert (u_dut.wb_data_q[i] == mem_q[u_dut.wb_addr_q[i]]);
          assert ((i + WB_N - 32'(u_dut.wb_rd_q)) % WB_N < 32'(u_dut.wb_cnt_q));
        end
      end
      if (!init_done) begin
        assert (u_dut.wb_cnt_q == '0 && u_dut.fl_vld_q == '0);
      end
      assert (32'(u_dut.rd_ptr_q) < DEPTH);
      // The live bit travels with its read; a dead result is neither repaired nor reported.
      assert (rsp_scrub == env_v_q[RSP_LAT-1]);
      for (int unsigned k = 0; k < RSP_LAT; k++) begin
        if (env_v_q[k]) begin
          assert (u_dut.fl_live_q[k] == env_live_q[k]);
        end
      end
      if (rsp_scrub) begin
        assert (rsp_live == env_live_q[RSP_LAT-1]);
      end
      if (env_v_q[RSP_LAT-1] && !env_live_q[RSP_LAT-1]) begin
        assert (!u_dut.res_fix);
      end
      if (env_v_q[RSP_LAT-1] && !env_live_q[RSP_LAT-1]) begin
        assert (!u_dut.res_hold && !u_dut.res_rep);
      end
      // Reports: a waiting one only while no find is held, so never three at once.
      if (u_dut.rep2_q) begin
        assert (!u_dut.hf_vld_q);
      end
      assert (!(u_dut.rep2_q && u_dut.hf_rep && u_dut.res_rep));
      if (u_dut.hf_vld_q) begin
        assert (32'(u_dut.hf_addr_q) < DEPTH);
      end
      if (u_dut.js_vld_q) begin
        assert (32'(u_dut.js_addr_q) < DEPTH);
      end
      // User reads in flight match the environment's, never beside a scrub result.
      assert (envu_v_q == u_dut.ur_vld_q);
      assert (!(env_v_q[RSP_LAT-1] && envu_v_q[RSP_LAT-1]));
      assert (init_addr_q == u_dut.init_ptr_q);
    end
  end

endmodule
