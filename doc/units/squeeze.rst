Squeeze and output unit (hce_squeeze)
=====================================

One per core cluster, eclk domain. It turns one digest copy of the unified core into output
words: digest truncation, XOF output (one chunk per copy, with a skip for a resumed squeeze
position) and conversion from SHA-2 big-endian words and SHA-224/256 lane halves, or Keccak
little-endian lanes, into the output byte stream.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port group
     - Behaviour
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - ``hce_sqz_cmd_t``: job id, lane (SHA-224/256: which 32-bit half holds the digest),
       algorithm, ``skip`` (bytes of this copy already output), ``nbytes`` (bytes to output,
       at least 1, ``skip + nbytes`` within the copy), ``last``, ``fb``. One command per
       copy.
   * - ``dig_valid_i``, ``dig_ready_o``, ``dig_words_i``
     - the core's digest copy. ``dig_ready_o`` is high whenever the copy register is free,
       independent of the command channel, so the cluster may send the command before or
       after the copy.
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - ``hce_out_word_t`` OUT_DATA words, byte 0 in bits 7:0, 8 bytes each except the last of
       a command; ``burst_end`` on every ``OUT_BURST_WORDS``-th word of a command and on its
       last word; status ST_OK, detail 0.
   * - ``out_fb_o``, ``out_lane_o``
     - the ``fb`` bit and the ``lane`` field of the command of the word on ``out_o``,
       registered with it: the cluster's output mux sends a word with ``out_fb_o`` set to the
       feedback port of lane ``out_lane_o``'s chain sequencer (a chain step's output, the
       HMAC inner digest) instead of the output register. The words themselves are the same
       as without ``fb``.
   * - ``done_o``
     - pulse in the cycle the last word of a command transfers.

The ``last`` flag of the command is not needed by this unit: every command ends with
``burst_end`` and ``done_o``; the cluster uses ``last`` to know when to append the status.

Operation
---------

1. Copy: ``dig_words_i`` is registered (21 x 64 bits) when the copy register is free. The core
   can then start its next permutation at once. The command register loads the byte pointer
   (``skip``), the byte count and the burst counter when it takes the command.
2. Output order: one copy word is read per cycle through a 21-to-1 word select, and that word
   is converted by the command's algorithm and lane (no cycle of its own), word w holding
   output bytes 8w..8w+7:

   * SHA-2 64-bit: byte-reversed H0..H7 (big-endian bytes of each H word);
   * SHA-224/256: for the command's lane, the byte-reversed 32-bit halves of H(2w) and
     H(2w+1) (a 4-to-1 select of the lane's half pairs beside the word select);
   * Keccak: lanes 0..20 unchanged (already little-endian).

3. Emit: with both the copy and the command present, each output word takes 8 bytes from the
   pointer, clears the bytes past the remaining count and loads the output register when it
   is empty or transferring. With the pointer on a word boundary the word is the selected copy
   word. Otherwise the 8 bytes span two copy words: a register ``lo_q`` holds the word at the
   pointer and the select reads the word after it, then a byte shift; ``lo_q`` is loaded in one
   extra cycle at the start of such a command (``prime``, no output) and then takes the upper
   word of every word emitted, which is the lower word of the next. One select instead of two
   halves the read logic (``syn/synth_unit.sh hce_squeeze``: 9,237 cells and 1,288 um2 against
   10,981 and 1,457 with two selects and the output-order select in front of them). The copy and the command are
   released when the last word enters the output register, so the next copy can arrive while
   that word waits for ``out_ready_i``.

Latency and throughput
----------------------

The first word is on ``out_o`` one cycle after both the copy and the command are in their
registers (output register): two cycles after the copy transfer when the command was taken
before or with it; one cycle more when ``skip`` is not a multiple of 8 (a resumed squeeze at
an unaligned position; every digest and every new XOF block starts at byte 0). Then one word
per cycle while ``out_ready_i`` is high. A SHAKE256
rate block (17 words) is emitted well within the 26-cycle PERMUTE + DIGEST period of the core.

Timing
------

Registered boundary on both sides: the copy register takes the core's digest mux directly, and
the output word is registered. The longest internal path is the byte pointer through the
21-to-1 word select, the output-order conversion (three formats, driven by the command
register) and the 8-to-1 byte shift into the output register (``syn/synth_unit.sh
hce_squeeze``: worst slack +1,423 ps at 2.5 ns, at the output handshake).

Verification
------------

dv/unit/core checks every output word of every squeeze command (bytes, byte count,
``burst_end``, ``done_o``) and, since feedback, ``out_fb_o`` and ``out_lane_o`` against the
command's ``fb`` bit (random in a quarter of the commands) and lane.
