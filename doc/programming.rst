Programming model
=================

Rings and doorbells
-------------------

Each of the NUM_QUEUES queues is a pair of rings in memory:

* the submission queue (SQ): ``2**SQ_LOG2`` descriptors of 64 bytes at ``SQ_BASE`` (64-byte
  aligned), ``SQ_LOG2`` from 2 to 12;
* the completion queue (CQ): ``2**CQ_LOG2`` records of 16 bytes at ``CQ_BASE`` (16-byte
  aligned), ``CQ_LOG2`` from 2 to 12.

Software owns the SQ tail and the CQ head; the engine owns the SQ head and the CQ tail. Software
writes descriptors at the SQ tail and then writes the new tail to ``SQ_TAIL`` (the doorbell).
The engine writes records at the CQ tail in completion order. Each record carries a phase bit
that is 1 on the first pass around the CQ and flips on every later pass, so software finds new
records by comparing the phase bit with the one it expects, without reading ``CQ_TAIL``.
Software writes its new CQ head to ``CQ_HEAD`` after consuming records.

A queue launches a job only when it holds a CQ reservation: the records not yet consumed by
software plus the jobs of the queue in flight stay below the CQ size minus one. A full CQ
therefore stalls only its own queue.

Descriptor
----------

64 bytes, little-endian (``hce_pkg::hce_desc_t``). Every reserved field must be zero, else the
job completes ``DESC_INVALID``.

=========  ======  ============  ==========================================================
Bytes      Bits    Field         Meaning
=========  ======  ============  ==========================================================
0          8       op            0 HASH, 1 HMAC, 2 KMAC, 3 CHAIN, 4 TREE, 5 SAMPLE; others
                                 invalid
1 [3:0]    4       alg           algorithm, table below
1 [7:4]    4       reserved      zero
2 [0]      1       first         first part of a session: initialize the state
2 [1]      1       last          last part of a session: pad, finish and write the output
2 [2]      1       squeeze       continue XOF output from the saved context (no absorb)
2 [3]      1       fence         start only after every earlier job of the queue completed
2 [4]      1       irq           raise the CQ interrupt after this job's record
2 [5]      1       xof           KMAC only: KMACXOF (right_encode(0)); zero otherwise
2 [7:6]    2       reserved      zero
3          8       reserved      zero
4          8       ctx_slot      context slot of a session or of a CHAIN/TREE midstate
5          8       key_slot      key slot of HMAC and KMAC
6-7        16      reserved      zero
8-11       32      tag           returned in the completion record
12-15      32      out_len       output bytes; 0 selects the algorithm's default length
16-23      64      src_addr      source buffer, any byte alignment
24-31      64      dst_addr      destination buffer, any byte alignment
32-39      64      aux_addr      auxiliary buffer: N then S for cSHAKE, S for KMAC,
                                 template for CHAIN and TREE
40-43      32      src_len       source bytes
44-45      16      aux_len0      cSHAKE function-name bytes (N); CHAIN/TREE template bytes
46-47      16      aux_len1      customization-string bytes (S) of cSHAKE and KMAC
48-63      128     params        CHAIN, TREE or SAMPLE parameters; zero for others
=========  ======  ============  ==========================================================

Session flags: a one-shot job has first and last set. first without last starts a session,
neither flag is an update, last without first finishes it; squeeze continues the output of a
finished XOF session from its saved squeeze position. With squeeze set, last is ignored. Later
parts repeat the first part's op, alg, key_slot and (KMAC) xof flag; N and S are read in the
first part only; out_len and dst_addr are used by last and squeeze parts only (the decode
checks them in every part). Address bits above bit 47 must be zero.

Sessions after a bus error. A part whose source or cSHAKE N/S read answers SLVERR or DECERR
ends DATA_BUS and writes nothing to its context slot (the engine ends it before its save
starts, as every source beat comes before the save): the slot keeps what it held, the context
of the session's previous part, or, for a first part, whatever the slot held before (nothing, or
an earlier session's context). Software may send the failed part again. A last or squeeze part
whose destination write fails ends WRITE_BUS but has run to its end: a fixed-output last saves
nothing (the slot keeps the absorb context, so the last part may be sent again), and an XOF
last or squeeze part saves its squeeze state, so the next squeeze part continues after the
bytes of the failed output. ``test_session_bus_errors`` checks the source-read cases (first,
update, and a first on a slot holding a context) and both destination-write cases; an N/S read
error in a session is not tested.

Algorithms:

=====  ============  ================  =============  ==================================
Code   Algorithm     Block/rate bytes  Default bytes  Output length
=====  ============  ================  =============  ==================================
0      SHA-224       64                28             1..28 (truncation)
1      SHA-256       64                32             1..32
2      SHA-384       128               48             1..48
3      SHA-512       128               64             1..64
4      SHA-512/224   128               28             1..28
5      SHA-512/256   128               32             1..32
8      SHA3-224      144               28             1..28
9      SHA3-256      136               32             1..32
10     SHA3-384      104               48             1..48
11     SHA3-512      72                64             1..64
12     SHAKE128      168               32             any
13     SHAKE256      136               64             any
14     cSHAKE128     168               32             any
15     cSHAKE256     136               64             any
=====  ============  ================  =============  ==================================

Operations and the algorithms they accept: HASH takes every algorithm; HMAC takes the six SHA-2
algorithms; KMAC takes cSHAKE128 (KMAC128) and cSHAKE256 (KMAC256); CHAIN and TREE take every
algorithm except cSHAKE128 and cSHAKE256, whose auxiliary buffer would collide with the template
(the acceptance tests of the requirements use SHA-256, SHA-512 and SHAKE256). cSHAKE with both N
and S empty is SHAKE.

CHAIN parameters (bytes 48-63, ``hce_chain_params_t``): steps (1..255), two counter offsets in
the template (the second 0xFF when unused), counter width 1..4 bytes (big-endian), the offset and
length of the previous step's output patched into the template, the first counter value; bytes
54-55 and 60-63 are reserved (zero). The prefix length that every step's padding implies is
the byte count of the cached midstate in ctx_slot.

TREE parameters (``hce_tree_params_t``): leaf count 1..4096, the offsets of the children, the
node height and the node index in the template, the node (and leaf) length, an on-chip stack
limit and the scratch buffer address for node-stack spill. Leaf counts that are not a power of
two give the left-balanced tree of RFC 6962 section 2.1.

SAMPLE parameters (``hce_sample_params_t``):

=========  ======  ============  ==========================================================
Bytes      Bits    Field         Meaning
=========  ======  ============  ==========================================================
48-49      16      coef_count    N, coefficients written, 1..1024
50         8       group_bits    g, bits per candidate: 4, 8, 12, 16 or 24
51         8       width_bits    w, candidate bits kept after the mask, 1..g
52-55      32      modulus       q, a candidate is kept when below q, 1..2^w
56 [2:0]   3       coef_bytes    bytes per coefficient: 2 or 4
56 [3]     1       reserved      zero
56 [5:4]   2       map           value map: 0 none, 1 ETA2, 2 ETA4 (3 invalid)
56 [7:6]   2       reserved      zero
57-63      56      reserved      zero
=========  ======  ============  ==========================================================

Descriptor rules
----------------

The queue manager checks the rules marked "decode" before the job starts (a failure completes
``DESC_INVALID`` with the detail code of the queue-manager page: 14 for the CHAIN and TREE
rules, 15 for KMAC aux_len0, 11 for out_len above the digest); the rest is the engine's
behaviour. Fields that a job does not use (ctx_slot of a one-shot job, key_slot outside HMAC
and KMAC, the auxiliary buffer outside cSHAKE, KMAC, CHAIN and TREE) are ignored, except that
SAMPLE requires aux_len0 = aux_len1 = 0 and every address has bits 63:48 zero.

CHAIN (flags first and last set, squeeze clear; every algorithm except cSHAKE):

* decode: steps 1..255; ctr_width 1..4; ``ctr_off0 + ctr_width <= aux_len0``; ctr_off1 = 0xFF
  or ``ctr_off1 + ctr_width <= aux_len0``; fb_len 1..digest bytes of the algorithm and
  ``fb_off + fb_len <= aux_len0``; the template (aux_len0 bytes at aux_addr) is at least one
  byte and fits one block with its padding: ``aux_len0 <= block - 9`` (SHA-224/256: 55),
  ``block - 17`` (SHA-384/512 family: 111), ``rate - 1`` (SHA-3, SHAKE); aux_len1 = 0,
  src_len = 0, reserved bytes zero; ctx_slot < NUM_CONTEXTS.
* The midstate is the context in ctx_slot: valid, absorb phase, op HASH, the job's algorithm,
  no partial-block bytes; anything else ends the job CTX_INVALID (a double-bit word CTX_ECC,
  detail = slot). Its byte count P is the prefix length. Software makes it with a HASH job
  with first set and last clear over the prefix (P a multiple of the block size; P = 0, the
  initial state, is allowed).
* Step i = 0..steps-1 hashes ``prefix || T_i`` (P + aux_len0 bytes, padded as one message whose
  first P bytes are in the midstate). T_0 is the template with the counter patched; T_i
  (i >= 1) is the template with bytes fb_off..fb_off+fb_len-1 replaced by the first fb_len
  bytes of step i-1's output and then the counter patched. The counter value
  ``(ctr_start + i) mod 2^(8 ctr_width)`` is written big-endian in ctr_width bytes at ctr_off0
  and, unless 0xFF, at ctr_off1, in that order (where the two ranges overlap, the bytes written
  at ctr_off1 stand); counter bytes win over feedback bytes where they overlap.
* Output: the digest (fixed-output modes) or the XOF stream (SHAKE). Steps before the last
  produce fb_len bytes; the last step writes out_len bytes (0: the default length;
  fixed-output modes at most the digest) to dst_addr. out_bytes = out_len.

TREE (flags first and last set, squeeze clear; every algorithm except cSHAKE):

* decode: leaf_count 1..4096; node_len 1..digest bytes; ``src_len = leaf_count * node_len``;
  ``child_off + 2 node_len <= aux_len0``; height_off = 0xFF or ``height_off < aux_len0``;
  index_off = 0xFF or ``index_off + 4 <= aux_len0``; the template is at least one byte and at
  most two blocks with the padding (``2 block - 9`` SHA-224/256: 119, ``2 block - 17``
  SHA-384/512 family: 239) or one rate block (``rate - 1``, SHA-3 and SHAKE); out_len 0 or
  node_len; aux_len1 = 0; scratch_addr 64-byte aligned (bits 5:0 zero) and below 2^48;
  reserved byte 50 zero.
* Midstate as for CHAIN. Leaf j is bytes ``j node_len .. (j+1) node_len - 1`` of the source.
  A node hashes ``prefix || T`` where T is the template with the left child at child_off, the
  right child at child_off + node_len, the height byte at height_off and the 32-bit big-endian
  index at index_off; its value is the first node_len bytes of the output.
* Shape: RFC 6962 section 2.1 (left-balanced): for n leaves, MTH(D[0:n]) = node(MTH(D[0:k]),
  MTH(D[k:n])) with k the largest power of two below n; a single leaf is its own value (no
  hash). A node whose left subtree covers leaves a .. a + 2^h - 1 has height h + 1 and index
  ``a >> (h + 1)``. The root (node_len bytes) is written to dst_addr; leaf_count = 1 writes
  leaf 0 unchanged. out_bytes = node_len.
* The engine evaluates the tree with a stack in leaf order (push a leaf; while the two top
  entries have the same height, replace them by their parent; at the end fold the stack from
  the top): at most ceil(log2(leaf_count)) + 1 live entries.
* Spill: the job's on-chip limit is the smallest non-zero of stack_limit, the core's
  EREG_TREE_LIMIT field and TREE_STACK_ENTRIES (the tree runs on lane 0 and has the core's
  whole node stack), and at least 2. A push that finds the limit reached first writes the
  oldest on-chip entry (stack depth d, counted from the bottom of the whole stack) to
  ``scratch_addr + 64 d`` (a 64-byte spill burst), and an entry needed back is read from there.
  The scratch buffer must hold 64 bytes per entry up to the deepest spilled one and belongs to
  the engine while the job runs; an error on a spill write ends the job WRITE_BUS, on a spill
  read DATA_BUS (or DATA_ECC).

HMAC (alg SHA-2, key_slot < NUM_KEYS): H((K || 0..) xor opad || H((K || 0..) xor ipad || m))
of FIPS 198-1 with the key of the slot (0..64 bytes; no key is longer than a block of any SHA-2
variant, so none is hashed first); out_len 0 = the digest length, at most the digest (decode).
Sessions: the first part frames the ipad block, the last part runs the outer pass; update parts
as HASH; squeeze is invalid (decode: HMAC is fixed-output).

KMAC (alg cSHAKE128 = KMAC128, cSHAKE256 = KMAC256; flag xof = KMACXOF): SP 800-185 section
4.3 with N = "KMAC", S = the auxiliary buffer (aux_len1 bytes; decode: aux_len0 must be 0), the
slot's key, L = 8 out_len bits (right_encode(0) for KMACXOF), out_len 0 = 32 (KMAC128) or 64
(KMAC256) bytes, any length otherwise. Sessions as cSHAKE: the prefixes in the first part,
right_encode(L) in the last part; KMACXOF squeeze parts continue the output.

SAMPLE jobs
-----------

SAMPLE (alg SHAKE128 or SHAKE256; flags first and last set, squeeze and xof clear):

* decode (detail 7 for another algorithm, 8 for other flags, 11 for out_len, 14 for the
  rest): g in {4, 8, 12, 16, 24}; ``1 <= w <= g``; ``1 <= q <= 2^w``; ``1 <= N <= 1024``;
  coef_bytes 2 or 4, and 2 only with ``q <= 2^16`` (every kept value fits); map 0, or map 1
  (ETA2) with g = w = 4 and q = 15, or map 2 (ETA4) with g = w = 4 and q = 9; reserved bits
  and bytes zero; ``aux_len0 = aux_len1 = 0``; ``out_len = N x coef_bytes`` exactly (checked
  when coef_bytes is 2 or 4; another size fails the parameter rule, detail 14). ctx_slot
  and key_slot are not used. A build without FEAT_SAMPLE (REG_FEATURE bit 16) answers op 5
  with DESC_INVALID detail 5 (unknown operation).
* Function: the seed is the source buffer (src_len bytes, any length, 0 included; for example
  rho || j || i, 34 bytes). The job computes the XOF stream ``SHAKE(seed)`` and reads it as a
  bit string, least significant bit of byte 0 first; candidate k is bits ``k g .. k g + g - 1``
  of it (a 12-bit candidate spans a byte and a half, a 24-bit one three bytes), ANDed with
  ``2^w - 1``. A candidate z below q is kept, the others are dropped. The first N kept
  candidates are the output, in stream order.
* Value map: with map 0 the coefficient is z; with map 1 it is ``2 - (z mod 5)`` (z < 15),
  with map 2 ``4 - z`` (z < 9): the CoeffFromHalfByte maps of FIPS 204 (RejBoundedPoly),
  applied by a constant table.
* Output: N coefficients of coef_bytes bytes each, little-endian, at dst_addr (any alignment);
  a mapped value is written in two's complement (-1 is ``0xFFFF`` or ``0xFFFFFFFF``).
  out_bytes = N x coef_bytes.
* The XOF is squeezed one rate block at a time; no block after the one that holds the N-th
  kept candidate is needed. The engine may have started up to two blocks beyond it; their
  bytes are never written.
* The standards' samplers are these settings: ML-KEM SampleNTT (FIPS 203): SHAKE128, g = w =
  12, q = 3329, N = 256, 2 bytes; ML-DSA RejNTTPoly (FIPS 204): SHAKE128, g = 24, w = 23,
  q = 8380417, N = 256, 4 bytes; ML-DSA RejBoundedPoly (FIPS 204): SHAKE256, g = w = 4, q = 15
  with map 1 (eta = 2) or q = 9 with map 2 (eta = 4), N = 256, 2 or 4 bytes. The seed is the
  standard's (rho || j || i for SampleNTT, rho || s || r for RejNTTPoly, rho' || r for
  RejBoundedPoly, in the standard's byte order).
* Errors: a bus or ECC error on the seed read ends the job DATA_BUS or DATA_ECC with no output
  (the whole seed is absorbed before the first output word). A state-bank parity error in one
  group is retried from the start (the write DMA rewinds the output; the retry writes the same
  bytes); two groups, or a repeat in the retry, end the job STATE_PARITY. A write error ends it
  WRITE_BUS and may leave part of the output written.
* Abort and kill: a job that ends ABORTED (or STATE_PARITY) may have written a prefix of its
  output: the coefficient words that left the cluster before the kill reached it (after the
  abort reaches the cluster at most two more 8-byte words, the one in the cluster's output
  register and the one loaded in that cycle), each holding the bytes the job writes there when
  it completes. No byte past that prefix, and none past N x coef_bytes, is written. The prefix
  may be empty.

Completion record
-----------------

16 bytes, little-endian (``hce_pkg::hce_cpl_t``), written in one AXI burst:

=========  ======  ==========  ===============================================================
Bytes      Bits    Field       Meaning
=========  ======  ==========  ===============================================================
0-3        32      tag         the descriptor's tag
4-5        16      sq_idx      SQ index of the descriptor
6          8       status      table below
7 [0]      1       phase       1 on the first pass around the CQ, flips on each later pass
7 [7:1]    7       reserved    zero
8-11       32      out_bytes   output bytes the job passed to the write DMA (Status codes)
12-13      16      detail      error detail of the status (Status codes)
14-15      16      reserved    zero
=========  ======  ==========  ===============================================================

Status codes
------------

Every non-OK completion also writes an error-log record (status, queue, SQ index, tag, RAM and
address or slot) and applies the queue's error policy: HALT stops launching that queue's jobs
until software restarts it; CONTINUE goes on. Jobs of the queue that were launched before the
failing job's completion reached the queue manager still run to their own completion;
descriptors that were fetched or granted but not launched stay in the SQ (``SQ_HEAD`` counts
only descriptors that have left the queue manager) and are read again after the restart. An
error in one lane never changes the other lane's job or any other queue's. No output is written
for a job that ends with an error before its output phase; a WRITE_BUS job may have written part
of its output.

======  ===============  =================================================================
Code    Name             Cause and effect
======  ===============  =================================================================
0x00    OK               job done; out_bytes bytes written
0x01    DESC_INVALID     a reserved field is set, or the op, alg, flags, slot or length is
                         not allowed; detail names the field; no read or write issued
0x02    DESC_BUS         SLVERR or DECERR on the descriptor read; detail is the first error
                         response (2 SLVERR, 3 DECERR); the record's tag is 0 (AXI leaves
                         the data of an error beat undefined), its SQ index is exact
0x03    DESC_ECC         double-bit error in the descriptor prefetch buffer; the record's
                         tag is 0 (the tag field of the word is not trusted), its SQ index
                         is exact
0x04    DATA_BUS         SLVERR or DECERR on a source or auxiliary read; no output
0x05    DATA_ECC         double-bit error in the read reorder buffer; no output
0x06    WRITE_BUS        SLVERR or DECERR on an output write
0x07    STACK_ECC        double-bit error in a node stack
0x08    CTX_ECC          double-bit error in the context on restore; slot invalidated
0x09    CTX_INVALID      restore of an empty slot, or algorithm or key generation mismatch
0x0A    KEY_EMPTY        the key slot holds no key
0x0B    KEY_POLICY       the slot's policy does not allow the operation
0x0C    KEY_ZEROIZED     the slot was zeroized while the job used it; no output
0x0D    KEY_ECC          double-bit error in the key slot; slot invalidated
0x0E    STATE_PARITY     parity errors in two or more groups of a lane, or again on retry
0x0F    ABORTED          software aborted the queue
0x10    UNSUPPORTED      a valid descriptor for a function whose REG_FEATURE bit is clear in
                         the build; this release sets every function bit, so none of its
                         functions answers it
0x12    FAULT            a verified job's two runs differed (build option VERIFY,
                         :doc:`units/verify`); only matched output bursts were written
======  ===============  =================================================================

Detail of each status: DESC_INVALID the failing check's code (queue-manager page); DESC_BUS 2
(SLVERR) or 3 (DECERR); DESC_ECC the descriptor-buffer slot; CTX_INVALID and CTX_ECC the context
slot; STACK_ECC the node-stack word address; STATE_PARITY bits 1:0 the 32-bit halves in error,
bits 12:8 the state-bank lane of the first report or the midstate word, bit 14 set for the
midstate, bit 15 set when the attempt saw one report of one group; FAULT the compared word and
what differed (:doc:`units/verify`); WRITE_BUS keeps the detail of the job's own status, 0 for a
job that otherwise ended OK; 0 for OK, DATA_BUS, DATA_ECC, ABORTED, UNSUPPORTED and the KEY_*
statuses. out_bytes counts the output bytes the job passed to the write DMA; for WRITE_BUS,
ABORTED and STATE_PARITY that is the prefix it sent (0 for a completion the queue manager
writes).

A completion that the queue manager writes without running the job (DESC_INVALID, DESC_BUS,
DESC_ECC, and ABORTED before the job reached the engine) always raises the CQ interrupt, since its
descriptor's irq flag may be unreadable.

A single state-bank parity error in one group is corrected by retrying the lane's job once
from its start and is counted as a corrected event; other jobs' output is not held back while
the retry waits for its first attempt's writes. A failed completion-record write is logged
(status WRITE_BUS, address 0xFFFF), raises the error interrupt and halts the queue, and it
closes the queue's CQ: no record of the queue is written and CQ_TAIL stays at the failed
record's entry; every completion of the queue released meanwhile (the records already issued
behind the failed one, up to three, and every later one) is lost from the CQ and has its own
record-write error-log record (queue, SQ index, tag). Recovery:

1. Wait until the queue's STATUS shows no completion outstanding (bits 15:8 zero).
2. Take the records up to CQ_TAIL as usual, and the lost completions from the error log.
3. Write the CQ entries CQ_TAIL to CQ_TAIL + 3 (modulo the ring size) with the phase bit
   opposite to the one expected there next: the failed record's entry and the entries of the
   records issued behind it may hold bytes of the current pass that no BRESP confirmed.
4. Write CQ_HEAD = CQ_TAIL, then QCMD restart. The restart ends the HALT and reopens the CQ:
   the next record of the queue goes to CQ_TAIL with the phase of that entry's pass (the phase
   software expects there), and the ring continues from there.

Disabling and enabling the queue (as at bring-up) also reopens the CQ, at entry 0 with phase
1.
