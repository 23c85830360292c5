Padding and framing (hce_pad)
=============================

One padding unit per core cluster, in the eclk domain. It turns the byte streams of a core's
two lanes into whole blocks of the core's block buffer: an optional prefix built on chip, the
message, and the padding of the algorithm. One 64-bit datapath serves both lanes; each lane has
its own job registers, 128-bit byte counter and byte packer. The organisation follows
"SHARMONY: Composing SHA-2 and SHA-3 Hardware for Crypto-Agile PQC" (TCHES 2026), section 3.3:
one byte-oriented 64-bit streaming padding engine for SHA-2, SHA-3 and SHAKE that decides
whether the padding fits the current block or continues in another one. This unit adds the
SP 800-185 encodings (left_encode, encode_string, bytepad) for cSHAKE, the HMAC and KMAC key
block port, and a second lane.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/cluster/hce_pad.sv``
     - the unit
   * - ``rtl/cluster/hce_cluster_pkg.sv``
     - ``hce_byte_word_t`` (input word), ``hce_key_word_t`` (key port word),
       ``hce_pfx_recipe_t`` (prefix recipe), ``hce_pad_job_t`` (padding job)

Interface
---------

.. list-table::
   :header-rows: 1

   * - Ports
     - Behaviour
   * - ``ctrl_pad_start_i[l]``, ``ctrl_pad_job_i``
     - start pulse of lane l with its job: algorithm, prefix recipe, empty-source flag, the
       plain-SHAKE flag (cSHAKE with empty N and S is SHAKE, suffix 0x1F), ``resume`` (a
       session part: keep the lane's byte count, partial block, word index and suffix) and
       ``part`` (a non-final part: no padding; the lane stops after its last whole block).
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
     - key-store prefix port (see below); tied off in this build.
   * - ``pad_core_bb_wr_valid_o``, ``pad_core_bb_wr_o``
     - block-buffer writes (``hce_bb_wr_t``), one 64-bit pad word per cycle, no ready.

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
part without a prefix writes nothing.

Padding rules
-------------

The message bytes are counted (all bytes written before the padding, so a future HMAC key
block counts too) in a 128-bit counter per lane: a 64-bit adder per cycle with the carry into
the upper 64 bits registered; the padding step that writes the length waits for a pending
carry. Let b be the byte count of the message's last word (0..7 bytes in the word that carries
the first pad byte).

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
   * - cSHAKE (this build)
     - all three encodings, string0 = N (aux_len0 bytes), string1 = S (aux_len1 bytes),
       X = F = 0: bytepad(encode_string(N) || encode_string(S), rate) (SP 800-185, sections
       2.3 and 3.3)
     - auxiliary read (N || S in one segment; the unit splits it at aux_len0)
   * - KMAC key block (next build)
     - left_encode(rate), left_encode(8 len0), string0 = K, no string1, X = F = 0:
       bytepad(encode_string(K), rate) (SP 800-185, section 4.3)
     - key port
   * - HMAC inner / outer key block (next build)
     - no encodings, string0 = K, X = F = 0x36 (ipad) or 0x5C (opad): (K || 0...) xor ipad /
       opad, one block (FIPS 198-1, section 4)
     - key port

left_encode of 8 len for len up to 65535 has one to three value bytes (2 to 4 bytes in all);
the encodings are formed in the start cycle from the lengths, so the string steps need no
arithmetic beyond a 16-bit down counter. Each step offers a chunk of 0..8 bytes to the lane's
packer (7 bytes of holding register): the packer emits a pad word whenever it holds 8 bytes.
A string step takes the rest of the current input word (from the byte offset already used) up
to the bytes left of the string; a word that holds the end of N and the start of S is used by
both string steps. The fill step completes the packer's word with F bytes and writes F words
up to the block boundary; the message then starts word-aligned in a new block.

Key-store port (next build): ``key_pad_word_i`` is an ``hce_byte_word_t`` with the lane that
asked for the key. While a lane is in a string step of a recipe with ``src = PFX_SRC_KEY``, it
takes key words of its own lane from this port instead of the sequencer; the key store sends
exactly len0 bytes (8 per word but the last). The controller will set the recipe from the job
(HMAC: ipad block before the message, and for the outer pass the opad block before the inner
digest; KMAC: the key block after the bytepad(encode_string("KMAC") || encode_string(S))
prefix, which needs one more recipe step or a second prefix pass, and right_encode(L) after the
message, which needs the tail of the message path to go through the packer). These extensions
are not built; the port is tied off in ``hce_cluster``. The key-port recipes themselves were run
by the designer on the unit alone (HMAC-SHA-224/256/512 ipad and opad blocks and the KMAC256 key
block, keys of 1 to 64 bytes, both lanes taking key words); no committed test covers them yet.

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
  the core drop whatever it does with that block.
* A start does not touch the lane's block state: the previous job's last block was captured
  before its digest, and a flushed job's block state is cleared by the flush.

Checks
------

``dv/assert/hce_cluster_chk.sv`` (bound by ``hce_cluster_bind.sv``) asserts: no buffer write
into a half after the cycle its block became ready, nor while it is held; no capture of a
lane's block in the cycle of a write into its half; a ready block stays ready until taken or
flushed; writes to words 0..20 with both halves or to a schedule-word pair with one half; and
every ``bb_taken_o`` matches an issued CORE_BLOCK.
