Padding and framing (hce_pad)
=============================

One padding unit per core cluster, in the eclk domain. It turns the byte streams of a core's
two lanes into whole blocks of the core's block buffer: an optional prefix built on chip, the
message, and the padding of the algorithm. One 64-bit datapath serves both lanes; each lane has
its own job registers, 128-bit byte counter and byte packer. The organisation follows
"SHARMONY: Composing SHA-2 and SHA-3 Hardware for Crypto-Agile PQC" (TCHES 2026), section 3.3:
one byte-oriented 64-bit streaming padding engine for SHA-2, SHA-3 and SHAKE that decides
whether the padding fits the current block or continues in another one. This unit adds the
SP 800-185 encodings (left_encode, right_encode, encode_string, bytepad) for cSHAKE and KMAC,
the HMAC and KMAC key blocks from the key port, a base count for CHAIN and TREE passes, and a
second lane.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/cluster/hce_pad.sv``
     - the unit's top: one ``hce_pad_lane`` per lane, lane selection, restore-write decode,
       stage-2 input select
   * - ``rtl/cluster/hce_pad_lane.sv``
     - stage 1 of one lane: job and recipe registers, phase steps, byte packer, block state
   * - ``rtl/cluster/hce_pad_fin.sv``
     - the padding word of a lane at its word index (Merkle-Damgard or sponge), combinational
   * - ``rtl/cluster/hce_pad_cnt.sv``
     - the lane's 128-bit byte counter and its base register (rebase)
   * - ``rtl/cluster/hce_pad_wr.sv``
     - stage 2: block-buffer format and write
   * - ``rtl/cluster/hce_pad_pkg.sv``
     - lane phases, buffer formats, the SP 800-185 encodings, the prefix recipes of cSHAKE,
       HMAC and KMAC, the byte moves of the packer
   * - ``rtl/cluster/hce_cluster_pkg.sv``
     - ``hce_byte_word_t`` (input word), ``hce_key_word_t`` (key port word),
       ``hce_pfx_recipe_t`` (prefix recipe), ``hce_pad_mac_e``, ``hce_pad_job_t`` (padding
       job), ``hce_pad_rs_t`` and ``hce_pad_sess_t`` (restore writes, session state)
   * - ``dv/assert/hce_pad_chk.sv``, ``dv/assert/hce_pad_bind.sv``
     - the unit's port checker, bound into every ``hce_pad``
   * - ``dv/unit/pad``
     - the unit bench (see Verification)

Interface
---------

.. list-table::
   :header-rows: 1

   * - Ports
     - Behaviour
   * - ``ctrl_pad_start_i[l]``, ``ctrl_pad_job_i``
     - start pulse of lane l with its job (one lane per cycle; the lane is idle): algorithm,
       cSHAKE prefix recipe, empty-source flag, the plain-SHAKE flag (cSHAKE with empty N and
       S is SHAKE, suffix 0x1F), ``resume`` (a session part: keep the lane's byte count,
       partial block, word index and suffix), ``part`` (a non-final part: no padding; the lane
       stops after its last whole block), and the MAC and rebase fields below.
   * - ``ctx_pad_rs_valid_i``, ``ctx_pad_rs_i``
     - restore writes of the save/restore engine (``hce_pad_rs_t``): the byte count (low,
       high), a partial-block pad word in message order that stage 2 writes at its word
       index in the lane's buffer format (stage 1 waits in that cycle), and last the tail:
       word index, packer bytes and the cSHAKE suffix. Sent only while the lane is held.
   * - ``pad_ctrl_idle_o[l]``, ``pad_ctx_sess_o[l]``
     - lane l has nothing to write (no step left, no block waiting, no word in stage 2) /
       its byte count, word index, packer bytes and their number, read by a save.
   * - ``ctrl_pad_flush_i[l]``
     - drop lane l's job (abort, poison, parity): the lane returns to idle, its packer and
       block state are cleared and a stage-2 word of the lane is not written.
   * - ``pad_ctrl_blk_ready_o[l]``, ``pad_ctrl_blk_final_o[l]``
     - lane l's block is complete in the buffer at the end of this cycle (final: it is the
       job's last block). Rises in the cycle of the block's last buffer write (set when stage 1
       builds that word) and stays until ``ctrl_pad_taken_i[l]``. A CORE_BLOCK granted in that
       cycle reaches the core through the controller's command register, so the core captures
       the buffer after the last write has landed.
   * - ``ctrl_pad_taken_i[l]``
     - the core captured a CORE_BLOCK that held lane l's block (from ``bb_taken_o`` and the
       controller's record of the lane masks in flight).
   * - ``ctrl_pad_hold_i[l]``
     - lane l may not write the buffer: a CORE_BLOCK with that lane is not yet captured, or a
       CORE_CLEAR that zeroes its half has not yet run. A 64-bit or Keccak job on lane 0
       writes both halves and is also held for lane 1's half.
   * - ``seq_pad_valid_i[l]``, ``seq_pad_ready_o[l]``, ``seq_pad_word_i[l]``
     - lane l's read bytes from the sequencer: 64-bit words, bytes from bit 0, a byte count
       (8 on every word but a segment's last) and the segment-last flag; bytes above the count
       are zero.
   * - ``key_pad_valid_i``, ``key_pad_ready_o``, ``key_pad_word_i``
     - key-store prefix port (see Key-store port); in ``hce_cluster`` driven by
       ``hce_cluster_key`` with the key store's beats.
   * - ``pad_core_bb_wr_valid_o``, ``pad_core_bb_wr_o``
     - block-buffer writes (``hce_bb_wr_t``), one 64-bit pad word per cycle, no ready.

Job fields
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``mac``
     - ``PAD_MAC_NONE``: the cSHAKE recipe ``pfx`` (enabled by ``pfx.enable``).
       ``PAD_MAC_IPAD`` / ``PAD_MAC_OPAD``: one block of (K || 0..) xor 0x36.. / 0x5C.. before
       the message (block 64 or 128 bytes). ``PAD_MAC_KMAC``: bytepad(encode_string("KMAC")
       || encode_string(S), rate), then bytepad(encode_string(K), rate), then the message.
       ``pfx`` is not used when ``mac`` is set. First parts only (``resume`` = 0).
   * - ``key_len``
     - K: key_len bytes (0..64) from the key port, 8 per word but the last; 0 sends no word
   * - ``s_len``
     - KMAC: S is the first s_len bytes of the lane's input, delivered as their own segment
       before the message segment (0: no S segment)
   * - ``kmac_tail``, ``kmac_l``
     - after the message, right_encode(kmac_l) (kmac_l up to 35 bits: L = 8 out_len for a
       32-bit out_len, 0 for KMACXOF), then the cSHAKE padding (suffix 0x04). One-shot KMAC
       sets it with ``mac`` = KMAC; a KMAC session sets it in its final part (``resume`` = 1).
       A KMAC job always pads with 0x04: the plain-SHAKE flag is ignored with ``mac`` set and,
       in a final part with ``kmac_tail``, in the restored tail
   * - ``rebase``
     - the byte count starts at the lane's base (the value of its last ``PAD_RS_CNT_LO`` /
       ``PAD_RS_CNT_HI`` restore writes), word index 0, empty packer: a CHAIN or TREE pass
       after the first, from the SHA-2 midstate the core keeps. ``resume`` is not needed
       with it (rebase wins for the count and the partial block)

Buffer formats
--------------

Stage 1 builds pad words in message byte order (message byte 8i in bits 7:0 of pad word i);
stage 2 writes them in the format of the core:

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Pad words per block
     - Buffer write
   * - SHA-3, SHAKE, cSHAKE
     - rate / 8 (9, 13, 17, 18 or 21)
     - word i = pad word i (little-endian lane), both halves
   * - SHA-384, SHA-512, SHA-512/224, SHA-512/256
     - 16
     - word i = byte-reversed pad word i (big-endian W_i), both halves
   * - SHA-224, SHA-256
     - 8
     - one pair write per pad word (index ``BB_PAIR_BASE`` + i, see :doc:`core`): word 2i and
       2i+1 take the big-endian 32-bit values of bytes 0..3 and 4..7, in lane 0's half
       (bits 31:0) or lane 1's half (bits 63:32)

Sessions
--------

Message words go through the lane's packer (as the prefix strings do): a word is emitted
whenever the packer holds 8 bytes, so a message continues at any byte offset of the block
(the packer holds the last 0..7 bytes of a restored partial block). After the message's last
word a final part pads from the held bytes (the first padding word takes them); a non-final
part stops, keeping its partial block: pad words 0..widx-1 in the buffer, the rest in the
packer. A block completed by the last word is a normal (not final) block. An empty non-final
part without a prefix writes nothing. HMAC and KMAC sessions frame their prefix blocks in the
first part; a KMAC session's final part (``resume``, ``kmac_tail``) adds right_encode(L)
after its message through the packer, at any byte offset.

Padding rules
-------------

The message bytes are counted (all bytes written before the padding: prefix blocks, HMAC key block,
message, right_encode(L)) in a 128-bit counter per lane (``hce_pad_cnt``): a 64-bit adder per cycle
with the carry into the upper 64 bits registered; the padding step that writes the length waits for
a pending carry. Let b be the byte count of the message's last word (0..7 bytes in the word that
carries the first pad byte).

* Merkle-Damgard (FIPS 180-4, section 5.1): byte 0x80 after the message, zeros, and the
  message length in bits, big-endian, in the block's last 16 bytes (SHA-384/512 family, 128-bit
  length in pad words 14 and 15) or last 8 bytes (SHA-224/256, 64-bit length in pad word 7).
  When the 0x80 byte falls at or after the length field, the block ends in zeros and one more
  block holds zeros and the length.
* Sponge (FIPS 202, sections 5.1 and 6; SP 800-185, section 3.3): the domain suffix byte after
  the message (SHA-3 0x06, SHAKE 0x1F, cSHAKE 0x04), zeros, and 0x80 ORed into the last byte of
  the rate; when the suffix is the last byte of the rate both meet in one byte (0x86, 0x9F,
  0x84).
* A message that ends on a word boundary places the pad byte at byte 0 of the next pad word;
  an empty message starts the padding at once (or right after the prefix).

Every length within 9 bytes of a block or rate boundary takes one of these branches without a
special case: the pad-byte position and the length fit are evaluated per pad word from the
word index, not from the total length.

Prefix recipe
-------------

A prefix is framed from a recipe (``hce_pfx_recipe_t``):

  [left_encode(rate)] [left_encode(8 len0)] (string0 xor X) [left_encode(8 len1)]
  (string1 xor X), then fill bytes F up to the next block boundary

.. list-table::
   :header-rows: 1

   * - Use
     - Recipe
     - Source
   * - cSHAKE (``mac`` none, ``pfx`` from the controller)
     - all three encodings, string0 = N (aux_len0 bytes), string1 = S (aux_len1 bytes),
       X = F = 0: bytepad(encode_string(N) || encode_string(S), rate) (SP 800-185, sections
       2.3 and 3.3)
     - auxiliary read (N || S in one segment; the unit splits it at aux_len0)
   * - HMAC inner / outer key block
     - no encodings, string0 = K, X = F = 0x36 (ipad) or 0x5C (opad): (K || 0...) xor ipad /
       opad, one block (FIPS 198-1, section 4). An empty key fills one whole block with F.
     - key port
   * - KMAC, first group
     - left_encode(rate), chunk 0 = left_encode(32) || "KMAC" (encode_string(N) as one 6-byte
       chunk, no string 0), left_encode(8 s_len), string1 = S, X = F = 0:
       bytepad(encode_string("KMAC") || encode_string(S), rate) (SP 800-185, section 4.3)
     - auxiliary segment (s_len bytes)
   * - KMAC, second group
     - left_encode(rate), left_encode(8 key_len), string0 = K, X = F = 0:
       bytepad(encode_string(K), rate)
     - key port

The lane registers the recipe of its current group (``hce_pfx_recipe_t``) and the encoding
chunks at the start, from the job fields, so the steps read registers only. A KMAC job's first
fill step, once the block is complete, loads the second group's recipe and left_encode(8
key_len) and returns to left_encode(rate); the group switch costs one step cycle without a
write. left_encode of 8 len for len up to 65535 has one to three value bytes (2 to 4 bytes in
all), right_encode of L up to 35 bits one to five (2 to 6 bytes): every chunk fits the packer
(at most 8 bytes per step). A string step needs no arithmetic beyond a 16-bit down counter.
Each step offers a chunk of 0..8 bytes to the lane's packer (7 bytes of holding register): the
packer emits a pad word whenever it holds 8 bytes. A string step takes the rest of the current
input word (from the byte offset already used) up to the bytes left of the string; a word that
holds the end of N and the start of S is used by both string steps. The fill step completes the
packer's word with F bytes and writes F words up to the block boundary; the message then starts
word-aligned in a new block.

KMAC tail. After the message's last word a final part with ``kmac_tail`` takes one tail step:
right_encode(kmac_l), formed at the start into a register, goes into the packer behind the held
message bytes (a word is emitted when they reach 8), then the sponge padding starts from the
packer with the cSHAKE suffix 0x04. The tail bytes are counted like message bytes.

Key-store port. ``key_pad_word_i`` is an ``hce_byte_word_t`` with the lane that asked for the
key. While a lane is in a string step of a recipe with ``src = PFX_SRC_KEY``, it takes key words
of its own lane from this port instead of the sequencer; the key store sends exactly key_len
bytes (8 per word but the last). A word of the other lane waits on the port: the key store
streams one FETCH at a time per cluster; the controller sends FETCH at the start of the ipad and
opad blocks, and for KMAC when the lane raises ``key_due_o`` (``pad_key_due_o``: the first group,
N and S, is in its fill step), so a KMAC job's key words arrive while the first group's last
block is filled and never wait on the port while S is read. In
``hce_cluster`` the port is driven by ``hce_cluster_key``, which passes the key store's beats.

Key shares (``MASKED_KECCAK`` = 1, :doc:`masking`). Each key word comes with its share 1 on
``key_pad_data1_i`` (a masked job's key is ``key_pad_word_i.word.data xor key_pad_data1_i``; an
unmasked job's share 1 is zero, the key store gives it the joined key). Each lane has a second
packer (``hold1``, 56 bits) that takes, in a key string step, the same bytes of share 1 that the
first packer takes of share 0 (``bytes_down`` by the same offset, masked to the same count,
without the recipe's XOR byte, which is public and goes into share 0 only) and zero in every
other step, and shifts and empties with the first packer's counts. A pad word's share 1 is that
packer's word (zero for the padding words of PH_FIN); stage 2 registers it beside share 0 and
writes it as ``pad_core_bb_wr_data1_o``, the core's ``bb_wr_data1_i`` (Keccak format; SHA-2
jobs are never masked and write zero). So a key byte's two shares enter the two block-buffer
shares at one position and no gate of the unit combines them; restore words write share 1
zero. Without the option the second packer and register do not exist and
``pad_core_bb_wr_data1_o`` is zero. Tested in the cluster bench's masked build
(``make -C dv/unit/cluster MASKED=1``: its key-store model sends a masked job's key as two
random shares, and every masked KMAC digest is checked against pycryptodome).

Byte counter and rebase
-----------------------

``hce_pad_cnt`` keeps the count (two 64-bit registers, the carry into the high word registered)
and a 128-bit base register per lane. The restore writes ``PAD_RS_CNT_LO`` and
``PAD_RS_CNT_HI`` load the count and the base together. A start clears the count (``resume``
= 0), keeps it (``resume`` = 1), or loads the base (``rebase``), which also clears the word
index and the packer. The first pass of a CHAIN or TREE job restores the midstate context (its
count P, a multiple of the block) while the lane is held; every later SHA-2 pass starts with
``rebase`` and frames its message as the bytes after P, so its length field is
8 (P + msg_len) however many bytes the previous pass added. A start without ``rebase`` leaves the
base for the next rebase. The base registers have no reset: a rebase start is sent only after a
restore of the lane.

Pipeline and throughput
-----------------------

* Stage 1 (one lane per cycle, round-robin when both lanes can step): a lane steps when it has
  work, its half is free (block not complete, no hold, no flush), its input word is there and,
  for a padding word, no counter carry is pending. The step builds one pad word or feeds the
  packer, and updates the lane's counters, word index, packer and phase.
* Stage 2: formats and writes the pad word in one cycle in every format (SHA-224/256: one
  pair write of two 32-bit schedule words into the lane's half), so it takes a word every
  cycle and stage 1 never waits for it. The unit fills the block buffer at 64 bits per cycle:
  a single SHA-224/256 lane writes its 8 pad words in 8 cycles when its input has the bytes,
  and a dual-lane pair interleaves the two lanes' words (each lane keeps its own byte counter,
  packer and word index).

After ``bb_taken_o`` in cycle t the controller's take pulse frees the lane's half; stage 1
builds the next block's first word in t+1 and stage 2 writes it in t+2. A block of n pad
words is written in cycles t+2..t+n+1 and ready in t+n+1, long before the core finishes: Keccak
rate blocks (at most 21 writes) within the 24-cycle permutation, SHA-512 blocks (16 writes)
within 84 cycles, and the two lanes of a SHA-224/256 pair (2 x 8 writes, interleaved) within
68 cycles. Measured in simulation with the core, 4 KiB messages, read data without stalls:
SHA-512 84, SHA-256 block pair 68, SHAKE256 24 eclk per block (AXI_DATA_W 128 and 64).

Ordering and hazards
--------------------

* A lane writes its half only while the half is free: after its block is complete it writes
  nothing until the core has captured it, and the controller holds the lane while a
  CORE_BLOCK with the lane is issued but not yet captured (after a flush the block state is
  gone, the hold is not) or a CORE_CLEAR that would zero the half has not run. A 64-bit or
  Keccak job on lane 0 writes both halves, so lane 1's hold applies to it too (a killed
  lane-1 job's last block or its clear may still be in flight when lane 0 starts).
* Flush wins over every other update of the lane in that cycle; a stage-2 word of the lane is
  dropped and block ready is cleared. A flush in the cycle of a block's last write can meet
  block ready (as a flush can meet any ready block): the controller's kill of the lane makes
  the core drop whatever it does with that block. A flushed lane takes no more words: the
  rest of its message segment and of its key FETCH (key words tagged with the lane) are
  drained by the sequencer and the cluster, not by this unit.
* A start does not touch the lane's block state: the previous job's last block was captured
  before its digest, and a flushed job's block state is cleared by the flush.

Timing
------

``make synth-pad`` synthesizes the unit alone with ``syn/synth_unit.sh`` (Yosys with the slang
frontend, ABC at the clock period, OpenSTA at the ASAP7 RVT slow corner before placement, ideal
clocks, eclk 2500 ps, 50 ps uncertainty, 500 ps delay on every input and output), with the key
port live (the ``make synth-core`` run below predates the cluster's key use and had the port
tied off; ``hce_cluster`` now drives it from ``hce_cluster_key``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 10,470 (1,128 flops), area 1,355 um2, with the KMAC ``key_due_o`` (before: 10,351 cells;
       before the split and the MAC framing: 8,846 cells, 762 flops, 1,099 um2; the flops
       added are the two 128-bit base registers, the right_encode registers and the wider
       encoding chunks)
   * - setup
     - WNS 0 ps, TNS 0 ps; worst slack +902.4 ps, ``key_pad_word_i`` to ``key_pad_ready_o``
       (a port-to-port path: the port's input and output delays, 1,000 ps, are in it; +967.5
       ps before)
   * - worst register endpoint
     - +1,033 ps: the byte counter (``pad_ctx_sess_o`` bits) from the key port with its 500 ps
       input delay; the stage-2 word register +1,037 ps
   * - hold
     - worst slack +31.2 ps

In the cluster the key port is driven from ``hce_cluster_key``'s beat buffer head register and
the kill level (a few gates), which is less than the 500 ps input delay of this run; the key
store's beat FIFO ends at that buffer. So the worst eclk path of ``make synth`` (+90 ps, from
the beat FIFO's read pointer through the cluster's key port into the byte counter) is cut in
two register-to-register paths; ``make synth`` itself was not run again.

``make synth-core`` (the whole cluster, measured before the cluster drove the key port, which
was then tied off) with this unit: 88,562 cells (7,772
flops), WNS 0 ps, worst slack +555.8 ps on the path the cluster page names (the sequencer's word
FIFO to the byte counter's low word: the counter's input select gained the rebase and tail
terms), hold +17.2 ps.

The key port and the message input reach the block-buffer write only through the stage-2
register, as before; the recipe, encoding and tail chunks are registers. Not measured: timing
after placement and routing, and the fast corner.

Checks
------

``dv/assert/hce_cluster_chk.sv`` (bound by ``hce_cluster_bind.sv``) asserts: no buffer write
into a half after the cycle its block became ready, nor while it is held; no capture of a
lane's block in the cycle of a write into its half; a ready block stays ready until taken or
flushed; writes to words 0..20 with both halves or to a schedule-word pair with one half; and
every ``bb_taken_o`` matches an issued CORE_BLOCK.

``dv/assert/hce_pad_chk.sv`` (bound into every ``hce_pad`` by ``hce_pad_bind.sv``) asserts at
the unit's ports: ready only with valid on each lane's word stream and on the key port; at most
one lane start per cycle, and only on an idle lane; block final stable while the block waits;
block ready held until taken or flushed; no write of a lane (a pair write into its half, or a
64-bit write for lane 0) from a step made while it was held or after its block became ready,
restore words excepted; writes within the buffer formats.

Verification
------------

``dv/unit/pad`` (cocotb, Verilator, assertions on with ``hce_pad_chk``, random initial state)
drives starts, message words, key words, holds, takes and restore writes, with random gaps on
the message and key inputs, random holds and random take delays. A model of the core's block
buffer captures the writes; at each take the lane's block is turned back into message-order
bytes, and the whole padded stream of a job is compared with the framing written in Python from
FIPS 180-4 section 5.1, FIPS 202 sections 5.1 and 6, SP 800-185 sections 2.3, 3.3 and 4.3 and
FIPS 198-1 section 4 (``pad_frames.py``), with the final flag on the last block only. The
blocks are also hashed with the reference model's compression functions and compared with
hashlib, hmac and pycryptodome (KMAC, or its cSHAKE with N = "KMAC" for keys shorter than its
KMAC takes, for L = 0 and for L of five value bytes).

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``test_pad_sha2``
     - the six SHA-2 functions, every length within 9 bytes of a block boundary and of the
       length-field spill point for 0..2 blocks, random lengths, SHA-224/256 on both lanes;
       24 dual-lane pairs (636 jobs)
   * - ``test_pad_keccak``
     - SHA3-*, SHAKE*, cSHAKE* with random N and S (plain SHAKE suffix for empty N and S),
       every length within 9 bytes of a rate boundary for 0..2 blocks; N and S over several
       blocks, and of 8 KiB and more (422 jobs)
   * - ``test_pad_hmac``
     - inner and outer passes for the six SHA-2 functions, keys of 0, 1, 55, 56, 63, 64 bytes
       and random, both lanes for SHA-224/256; the outer digest against hmac; dual-lane pairs
       (96 runs)
   * - ``test_pad_kmac``
     - KMAC128 and KMAC256: S of 0..300 bytes (including the length that ends the first group
       on the rate), keys of 0..64 bytes, messages of 0..2 blocks with every length within 9
       bytes of a rate boundary, L of 0, 8, 256, 2^32, 8 (2^32 - 1) and random, and L of one
       to five value bytes at their smallest, largest and leading-bit-only values (2^32 x 8 =
       2^35 does not fit ``kmac_l``: L = 8 out_len with a 32-bit out_len is at most
       8 (2^32 - 1)); the byte count after each job; plain-SHAKE flags on KMAC starts and
       restored tails (ignored); S of 8 KiB and more; KMAC sessions, resident or restored
       (122 jobs)
   * - ``test_pad_rebase``
     - a restored base count P (0..3 blocks, near 2^61 for SHA-224/256, just below 2^64 for the
       SHA-512 family so the count carries during the pass, above 2^64 with the high word
       restored), then rebase passes with and without ``resume``, a non-final plain part in
       between (a rebase then starts a new block), both lanes with their own bases; digests
       from the prefix midstate against hashlib (280 passes)
   * - ``test_pad_session``
     - 2 to 4 parts per session, every algorithm, cSHAKE and HMAC prefixes in the first part,
       resident or restored (another job on the lane, the buffer overwritten, sometimes a
       flush, then count, partial-block words and tail from restore writes, for SHA-224/256
       mostly while the other lane runs a job); the session state after each non-final part
       checked (96 sessions)
   * - ``test_pad_flush``
     - flushes at random points of HASH, HMAC and KMAC jobs and of one lane of a pair; no write
       of the lane after the flush, idle after it, the next job and the other lane right

Run for this page: ``make -C dv/unit/pad``: 7 tests, 7 pass (about 15 s of simulation after the
build). ``make -C dv/unit/cluster`` at AXI_DATA_W 128 and 64, with ``hce_pad_chk`` bound as well: 14
of 14 pass at each width. Before the split the cluster suite gave the same results cycle for cycle
(same simulated time of every test). Sixteen one-line faults in the padding RTL (the opad byte, the
empty-key fill, the rebase count, the base high word, the KMAC tail step, its byte count and
right_encode length select, the key group switch and its encoding, the key-lane match, the rebase
partial-block clear, the restore-word priority over stage 1, the KMAC suffix guards, the length-fit
compare), each applied to a copy and run against this suite, all fail at least one test; five of
them needed the checks added for them (base high word, tail count, right_encode leading bit, rebase
with resume, restore beside a running lane). ``make -C dv/unit/pad RTL_COV=1`` (Verilator line,
branch and toggle coverage, verilator_coverage's annotation): every line and branch of
``hce_pad*.sv`` is hit, per source line with the two lane instances merged; in lane 1's instance the
Keccak and KMAC branches are not (the lane rules give lane 1 SHA-224/256 jobs only), and the
remaining misses of the summary (line 70.1 %, branch 94.8 %, toggle 96.1 % over all compiled files)
are functions of the shared packages that the unit does not call. The counter's high-word increment
is hit twice (the rebase bases that carry). ``make -C dv/top`` on both configurations with
``hce_pad_chk`` bound in every cluster: 30 of 30 tests pass on each; at that time the controller
sent no HMAC, KMAC or rebase job, so the framing ran only in the unit bench. The controller now
sends them (MAC framing for HMAC and KMAC, rebase for CHAIN and TREE passes), and the top-level
default set runs them in ``test_hmac``, ``test_kmac``, ``test_mac_sessions``, ``test_chain``
and ``test_tree`` on both configurations.
