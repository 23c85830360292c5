// hce_dma_pkg: payloads internal to the read DMA, write DMA and completion writer.
// Function : the burst descriptor that a read-DMA stream splitter hands to the issue arbiter,
//            the reorder-buffer slot entry that the release pipeline keeps per stream in issue
//            order, the closed write burst (data or spill) and the job completion passed from
//            the write DMA to the completion writer. Field widths cover the widest
//            configuration (128-bit AXI).
// Latency  : none (definitions only).
// Handshake: none.
package hce_dma_pkg;

  import hce_pkg::*;

  localparam int unsigned BURST_BEATS = 16;  // beats per full burst (AxLEN 15)
  localparam int unsigned BURST_LEN_W = 4;  // beats - 1
  localparam int unsigned BEAT_OFF_W = 4;  // byte offset inside a beat (16-byte beat)
  localparam int unsigned BEAT_NB_W = 5;  // valid bytes of a beat, 1..16
  localparam int unsigned SLOT_IDX_W = 4;  // ID index field width
  // Completion records in flight (AW issued, BRESP not received): per queue and in all.
  localparam int unsigned CPL_PER_QUEUE = 4;
  localparam int unsigned CPL_OUTSTANDING = 8;

  // Completion records that can be in flight at once with num_queues queues.
  function automatic int unsigned cpl_out_max(int unsigned num_queues);
    return (num_queues * CPL_PER_QUEUE < CPL_OUTSTANDING) ? num_queues * CPL_PER_QUEUE :
        CPL_OUTSTANDING;
  endfunction

  // One read burst of one command, from a stream splitter.
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;     // first byte of the burst (beat-aligned by the issuer)
    logic [BURST_LEN_W-1:0] len;      // beats - 1
    logic                   last;     // last burst of its command
    logic [BEAT_OFF_W-1:0]  off;      // command start address modulo the beat size
    logic                   flush;    // the command ends with an extra output-only beat
    logic [BEAT_NB_W-1:0]   tail_nb;  // valid bytes of the command's final output beat
  } hce_rdma_burst_t;

  // Reorder-buffer slot in the release order of its stream.
  typedef struct packed {
    logic [SLOT_IDX_W-1:0]  slot;
    logic [BURST_LEN_W-1:0] len;
    logic                   last;
    logic [BEAT_OFF_W-1:0]  off;
    logic                   flush;
    logic [BEAT_NB_W-1:0]   tail_nb;
  } hce_rdma_slot_t;

  // Spill bursts of one core in flight (AW issued, BRESP not received). One AXI ID per core, so
  // their BRESPs return in order and a FIFO of job ids per core maps each BRESP to its job.
  localparam int unsigned SPILL_PER_CORE = 4;

  // Closed write burst: its beats are all in the W FIFO, its AW is still to be issued.
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;   // beat-aligned start address
    logic [BURST_LEN_W-1:0] len;    // beats - 1
    logic [JOB_ID_W-1:0]    job;    // job the data belongs to
    logic                   spill;  // a spill burst: AWID {IDC_SPILL, core}, no write slot
    logic [CORE_ID_W-1:0]   core;   // spill: the core of the node stack
  } hce_wdma_burst_t;

  // Job completion from the write DMA to the completion writer: the job's STATUS word arrived
  // and every data BRESP of the job has returned.
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic                irq;        // raise the CQ interrupt after the record's BRESP
    logic [LEN_W-1:0]    out_bytes;  // output bytes written
    hce_direct_cpl_t     cpl;        // queue, SQ index, tag, status, detail
  } hce_job_cpl_t;

endpackage
