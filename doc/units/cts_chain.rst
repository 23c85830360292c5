Chain sequencer (hce_cts_chain)
===============================

One per cluster lane, eclk domain. It runs the message side of a CHAIN job (the
hash-based-signature inner loop of the requirements: one hash iterated up to 255 times over a
caller-supplied one-block template with a step counter and the previous step's output patched
in) and echoes the inner digest of an HMAC job as the message of its outer pass. The cluster
controller runs the passes on the core (CORE_INIT, the midstate restore, the padding start, the
blocks and one DIGEST per pass); this unit supplies the pass descriptors, the message of every
pass and takes the feedback. The contract is the section "Chain, tree, key and MAC channels"
of :doc:`../interfaces` (Descriptor rules / CHAIN, Inside the cluster); this page refines it.

Parameter ``TMPL_WORDS`` sets the template buffer: 21 words on lane 0 (the SHAKE128 rate: every
template of the algorithms other than SHA-224/256, ``rate - 1`` bytes at most, and a 64-byte
HMAC digest) and 4 on lane 1, which runs only SHA-224/256: a SHA-224/256 CHAIN template streams
through the unit into the padding unit once (no buffer, see Direct feedback), so lane 1's buffer
holds only an HMAC inner digest (32 bytes). It is checked at elaboration (at least 4 words, at
most 32 so that byte positions fit 8 bits); the bound checker asserts that a unit of fewer than
8 words takes SHA-224/256 jobs only.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port group
     - Behaviour
   * - ``ctrl_cts_start_i``, ``ctrl_cts_job_i`` (``hce_cts_job_t``)
     - start pulse in the controller's accept cycle of a CHAIN job, or of an HMAC job whose
       part is final. Uses ``op``, ``alg``, ``tmpl_len``, ``params``
       (``hce_chain_params_t``) and ``digest_bytes``.
   * - ``ctrl_cts_kill_i``
     - the lane's job ended (kill or end): everything of the job is dropped, the offered pass
       and message word are lowered without a transfer, and the unit is idle in the next
       cycle. A start in the cycle of a kill starts the next job.
   * - ``seq_cts_valid_i``, ``seq_cts_ready_o``, ``seq_cts_word_i``
     - template words from the lane's sequencer (job with ``to_cts``): bytes packed from
       byte 0, zero above ``nbytes``, ``last`` on the final word. Ready while the template
       loads into the buffer, or (SHA-224/256 CHAIN) in the cycle a word of pass 0's message
       loads into the output register: the word streams through.
   * - ``cts_ctrl_pass_valid_o``, ``ctrl_cts_pass_ready_i``, ``cts_ctrl_pass_o``
     - one ``hce_cts_pass_t`` per step: ``init`` PASS_INIT_RESTORE for step 0, PASS_INIT_MID
       for every later step (SHA-2 and Keccak: the core's midstate store holds the restored
       midstate; the cluster turns a PASS_INIT_MID into a restore when that store fails its
       parity check, cluster page, Midstate check, except at a ``bb_patch`` step, where the
       restore would overwrite the digest in H that the patch needs: there the attempt ends
       ST_RETRY and the job runs again from its start);
       ``last`` for step ``steps - 1``; ``fb_bytes`` = fb_len; ``msg_len`` = tmpl_len;
       ``bb_patch`` for the steps after the first of a SHA-224/256 CHAIN (no message, no
       padding start: the pass's CORE_INIT patches the block buffer), ``bb_fb`` for its steps
       before the last (no DIGEST: the digest stays in H for the next step's patch).
       Offered once the previous step's message has been sent (its last word transferred),
       while that step's feedback may still be due; the controller takes it only after the
       previous step's DIGEST grant (a ``bb_patch`` pass: after the previous step's block was
       captured). A ``bb_patch`` pass is offered two cycles after the previous take.
   * - ``cts_pad_valid_o``, ``cts_pad_ready_i``, ``cts_pad_word_o``
     - the message of the pass taken last (CHAIN: T_i, ``msg_len`` bytes; HMAC: the digest,
       ``digest_bytes`` bytes), 8 bytes per word, ``nbytes`` = ``msg_len`` mod 8 (or 8) and
       ``last`` on the final word, zero above ``nbytes``. While the previous step's
       feedback is due, the words before the first word with feedback bytes (word
       ``fb_off / 8``) go out; that word, and the last word, wait until it is in.
   * - ``fb_valid_i``, ``fb_ready_o``, ``fb_word_i``
     - squeeze DATA words of the lane's fb commands (bytes from byte 0, ``nbytes`` valid):
       fb_len bytes after a non-final CHAIN step, ``digest_bytes`` for HMAC. ``fb_ready_o``
       is always high: words that arrive after a kill, or when none is due, are taken and
       dropped, so the squeeze unit never stalls on this port.
   * - ``bb_patch_o`` (``hce_bb_patch_t``)
     - registered, to the core: ``en`` from the cycle after the first ``bb_patch`` take until
       the cycle after a kill or the next start; ``fb_be`` (message bytes fb_off ..
       fb_off + fb_len - 1) and ``fb_off`` from the start; the two counter windows (schedule
       word ``ctr_off / 4``, byte enables and bytes of the counter of the pass taken last,
       big-endian from byte ``ctr_off mod 4`` of the 8-byte window) from each ``bb_patch``
       take, held until the next take.
   * - ``cts_ctrl_idle_o``
     - no job, or the job's last pass taken and its whole message transferred.

Operation
---------

CHAIN (every algorithm but SHA-224/256, which takes the direct feedback described below). The
start loads the job fields and the counter (``ctr_start``), and the template words fill the
buffer from word 0. Once the last template word is in, pass 0 is offered. When the
controller takes pass i, the unit streams T_i: word w of the buffer, each byte at position
p = 8w + b replaced by counter byte p - ctr_off0 when 0 <= p - ctr_off0 < ctr_width, and by
counter byte p - ctr_off1 when ctr_off1 is not 0xFF and 0 <= p - ctr_off1 < ctr_width;
counter byte k is byte ``ctr_width - 1 - k`` of ``(ctr_start + i) mod 2^(8 ctr_width)``
(big-endian). Where the two counter ranges overlap, ctr_off1's bytes are used (the contract
writes the counter at ctr_off0 and then at ctr_off1). The patch is applied to the outgoing word
only, so the buffer holds only the template and the feedback, and counter bytes win over
feedback bytes as the contract requires. The counter steps after the pass's last word.

After a non-final pass the squeeze unit feeds back the first fb_len bytes of the step's output
(the controller's fb DIGEST). Feedback word j covers template bytes fb_off + 8j .. fb_off +
8j + 7: the word is shifted left by ``fb_off mod 8`` bytes into a 128-bit window with a 16-bit
byte-enable mask (the word's ``nbytes``; the squeeze unit sends exactly fb_len bytes), and the
two halves are written into buffer words ``fb_off / 8 + j`` and the next one with their byte
enables, in the cycle the word arrives. So
T_(i+1) is the template with bytes fb_off .. fb_off + fb_len - 1 replaced by step i's output
(the template bytes outside that range never change), then patched with counter i + 1.

Pass i + 1 is offered as soon as T_i has been sent, without waiting for step i's feedback: the
controller takes it at step i's DIGEST grant and starts CORE_INIT with the midstate and the
padding start while the squeeze unit copies the digest and sends the feedback. A flag set by
T_i's last word and cleared by the last feedback byte (or a kill) marks the feedback as due;
while it is set, T_(i+1) streams its words before word ``fb_off / 8`` (bytes no feedback byte of
step i can change) and holds at that word. The feedback never writes a buffer word before
``fb_off / 8``, so a word sent before it reads final bytes; the held word loads in the cycle of
the last feedback word, the bytes that word writes taken from the buffer's write data (a bypass
in front of the word select). The last word is held as well, so a pass's message never ends
before the previous feedback is in and the feedback pointers, reloaded by each non-final pass's
last word, never move while a feedback is being written. The last pass takes no feedback; the
job is done once its message has been sent.

Direct feedback (SHA-224/256 CHAIN). The start offers pass 0 at once (PASS_INIT_RESTORE,
``bb_fb`` unless it is the only step); when the controller takes it the template words stream
from the sequencer through the counter patch into the output register (the same stage as a
buffer word), so the padding unit builds step 0's block image: T_0, the padding and the
length. No feedback is ever due. Every later pass is a ``bb_patch`` pass with PASS_INIT_MID and
no message: its take loads the counter windows of its counter ``ctr_start + i`` into
``bb_patch_o`` and steps the counter, and the controller's CORE_INIT with ``mid`` for that pass
makes the core write, in the lane's half of the block buffer, the first fb_len bytes of the
lane's H (step i - 1's digest) at fb_off and then the counter bytes at ctr_off0 and ctr_off1
(counter bytes win), before H loads from M. The template bytes outside the feedback never
change, so the image is T_i with its padding: the pass runs one CORE_BLOCK. The controller takes
a ``bb_patch`` pass only after the previous pass's block was captured, so the core has applied
the previous counter windows before they change. The job is done once its last pass is taken.

HMAC outer message. The start (op OP_HMAC) waits for the inner digest: ``digest_bytes`` bytes
of feedback at offset 0, without a counter. Once they are in the buffer the digest is streamed
once as the outer pass's message, whenever the padding unit takes it. No pass descriptor is
offered (the controller runs the inner and outer passes itself).

Kill. The state returns to idle, the output register and a feedback word of the kill cycle are
dropped; the buffer keeps stale bytes, which no later job reads: a CHAIN job writes its whole
template before its first pass, an HMAC job its whole digest, and bytes past a message's
length are never sent (the output clears the bytes at and above ``nbytes``).

Per-step budget (direct feedback)
---------------------------------

The chains target of the requirements is 16 SHA-256 chains of 15 steps in 2,500 eclk on 8
lanes (4 cores, two lanes each): 30 steps per lane, 83 eclk per step with everything in. The
design takes the direct feedback path: for SHA-224/256 CHAIN jobs the padding unit builds the
block-buffer image of step 0 only (template, counter ``ctr_start``, padding and length). That
image stays in the lane's half of the core's block buffer (nothing else writes that half while
the job runs), so every later step changes only its counter bytes and its feedback bytes. The
SHA-2 ``CORE_INIT`` with ``mid`` of step i + 1 writes them: in its start cycle the core reads
the lane's H (step i's digest, complete after the chaining update) and writes the fb_len
digest bytes at fb_off and the counter ``ctr_start + i + 1`` at ctr_off0 / ctr_off1 (counter
bytes win) into the lane's half of words 0..15, while H and a..h load from the midstate
register M. No DIGEST, squeeze, feedback word, chain-sequencer message or padding start is
left in the loop of a non-final step. Budget per paired step (both lanes of one core, cycles
from one CORE_BLOCK start to the next):

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - Part
     - eclk
     - Note
   * - window load, pre-add, 64 rounds
     - 66
     - the core's block
   * - chaining update
     - 4
     - H final after the fourth step (the next block can not overlap it: its image needs H)
   * - CORE_INIT with mid and the patch, both lanes
     - 1
     - queued during the block; the two lanes' CORE_INITs go as one command when requested
       in the same cycle (2 cycles otherwise). The budget was first set at 2 (72 in all).
   * - total
     - 71
     - against 83; the first step adds the template read, the midstate restore and the
       padding of step 0, the last the DIGEST, the output and the STATUS word

SHA-384/512 and Keccak CHAIN jobs take the same direct path (one lane, the whole core). The
image of step 0 stays in the block buffer (a 64-bit or Keccak job owns both halves, and the
padding unit is idle for the lane while the job runs), and the CORE_INIT with ``mid`` of step
i + 1 patches it: SHA-384/512 from H0..H7 (step i's digest, big-endian, as SHA-256), Keccak
from state lanes 0..7 (the first 64 bytes of step i's output, the permutation's result, read
in the cycle the CORE_INIT loads the state from the midstate store; fb_len is at most 64 for
every algorithm). The issue's targets are SHA-512 at most 92 eclk per step per lane at the
``test_chain_perf_var`` layout and SHAKE256 at most 32 eclk per step per core at the
``test_chain_shake_perf`` layout (both first to last: template read, restore and output
included). Budget per step, one CORE_BLOCK start to the next:

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Part
     - SHA-384/512
     - Keccak
     - Note
   * - window load, pre-add, rounds (SHA-2); absorb with round 0, rounds 1..23 (Keccak)
     - 82
     - 24
     - the core's block
   * - chaining update
     - 4
     - 0
     - SHA-2: H final after the fourth step; Keccak: the state is final after round 23
   * - CORE_INIT with mid and the patch
     - 1
     - 1
     - queued behind the running block; the CORE_BLOCK is queued behind it
   * - total
     - 87
     - 25
     - against 92 and 32; what is left of the target per step (5 and 7 eclk, 75 and 105 per
       15-step job) pays for the first step's template read, midstate restore and padding
       and the last step's DIGEST, output and STATUS word

Microarchitecture
-----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Function
   * - State
     - IDLE, LOAD (template words), OFFER (pass descriptor), SEND (message words), FB (HMAC:
       the inner digest before the message); the count of passes still to run after the
       current one, pass 0 flag, HMAC and Keccak flags, the feedback-due flag. Reset
       asynchronously.
   * - Template buffer
     - ``TMPL_WORDS`` x 64-bit flops with one enable per byte; written by a template word
       (whole word at the load pointer) or by a feedback word (two words, byte enables). The
       bound checker asserts that the two never write in one cycle.
   * - Feedback stage
     - an arriving feedback word is shifted by the job's constant ``fb_off mod 8`` (an 8-to-1
       byte select per byte into a 128-bit window with 16 byte enables), its two buffer words
       are selected by index compares against the registered feedback word pointer, and the
       bytes are merged into the buffer flops: one stage from the port (the squeeze unit's
       output register) into the buffer.
   * - Message output stage
     - the buffer word at the read pointer (a ``TMPL_WORDS``-to-1 word select), the counter
       patch (per byte two 9-bit subtractions against the counter offsets, a compare with
       ``ctr_width`` and a 4-to-1 select of the registered big-endian counter bytes) and the
       byte count into the output register, one stage. The first word of a pass loads in the
       cycle the controller takes the pass (a pass is offered only once its counter bytes are
       registered), the others while the output register is empty or transferring; the hold
       is the registered feedback-due flag and a compare of the registered read pointer with
       ``fb_off / 8``, released by the last feedback word; the word select reads each byte
       from the buffer's write data where that byte is written in the same cycle (the feedback
       rotate and byte-enable merge in front of the word select, still one stage from the
       squeeze unit's output register). The bound checker asserts that no word from
       ``fb_off / 8`` on loads in a cycle that writes feedback other than the last feedback
       word.
   * - Counter
     - ``ctr_q`` (32 bits) and its four big-endian bytes for the job's width, registered
       whenever no message is being sent: the count changes after a pass's last word loads
       (or at a ``bb_patch`` take), and the next pass is not offered in the cycle after (so
       at least two cycles later).
   * - Patch register
     - ``hce_bb_patch_t`` flops: the feedback byte mask (64 compares of the byte position
       against fb_off and fb_off + fb_len, at the start) and per counter the window word, 8
       byte enables and 8 bytes (a 4-to-1 select of the registered counter bytes per byte) at
       a ``bb_patch`` take. The core's patch logic reads only these flops and its own H.

Latency and throughput
----------------------

A taken pass's first message word is on ``cts_pad_word_o`` in the cycle after the take, then
one word per cycle while ``cts_pad_ready_i`` is high (a SHA-256 template of 55 bytes: 7
words). The next pass is offered two cycles after the previous pass's last word loads (once
that word has transferred). A feedback word is in the buffer at the end of the cycle it is
taken; a word held for the feedback is on the port in the cycle after the last feedback word
(the HMAC message: two cycles after).
The template load takes one word per cycle. A SHA-224/256 CHAIN offers pass 0 two cycles after
its start; its words stream at one per cycle as the sequencer delivers them; a ``bb_patch``
pass is offered two cycles after the previous take. ``test_cts_chain_latency`` checks with
every ready high that every message word comes in the earliest cycle these rules allow, that
both the overlap and the hold occur (SHA-512, SHAKE256), and that ``bb_patch`` passes are taken
every second cycle.

For the chains target of the requirements (16 SHA-256 chains of 15 steps in 2,500 eclk on 8
lanes: 83 cycles per step) the loop of one step is the budget above (72 eclk per paired step;
71 where the two lanes' CORE_INITs go as one command). Measured figures are in Results.

SHAKE256 chains (INFO, no target): ``make -C dv/top perf`` runs ``test_chain_shake_perf``
(``perf_datacenter_rot_test_chain_shake_perf.txt``): eight chains of 15 steps from one cached
one-block midstate, one 136-byte rate block per step, 20-cycle memory, on the four cores of
Datacenter-RoT. Every Keccak step restored its 25-lane midstate from the context store before
the midstate store held it: 3,756 eclk, 125.2 eclk per step per lane. With every step after
the first started from the core's midstate store: 1,789 eclk, 59.6 eclk per step per lane.

Timing
------

eclk 2.5 ns at the ASAP7 slow corner. The rotate and the counter patch are one stage each,
with registered controls (feedback pointer, shift amount, counter bytes, offsets) and
registered outputs (buffer, message word). ``syn/synth_unit.sh hce_cts_chain
rtl/cluster/cluster.f eclk`` (Yosys for ASAP7 RVT, slow corner, OpenSTA, before placement,
``TMPL_WORDS`` = 21, every port delayed by 20 % of the period), with the feedback hold and
its bypass: 14,456 cells (1,577 flops), worst setup slack +1,268 ps (``fb_word_i`` through the
rotate, the bypass, the word select and the counter patch into ``cts_pad_word_o``), worst
hold slack +48 ps. The lane-1 configuration
(``TMPL_WORDS`` = 8), run once before the feedback hold was added through a wrapper module
that sets the parameter (the script takes no parameters; the wrapper is not part of the
project): 6,288 cells (738 flops), +1,474 ps, hold +28 ps; not run again. Inside the cluster
the feedback port and the pass ready come through the output mux and the controller; their
paths are the cluster's synthesis run's, and ``make synth-core`` has not been run since the
cluster instantiated the unit (see :doc:`cluster`). The figures above are of the previous release; the unit was
not synthesized again after the direct feedback (the streamed template word, the patch
register; the streamed word enters the same counter-patch stage as a buffer word, from the
sequencer's word FIFO output). The core's patch path is timed in :doc:`core` (Midstate).

Verification
------------

dv/unit/cts_chain (cocotb, Verilator, assertions on, random initial state), run as
``make -C dv/unit/cts_chain`` (lane 0, ``TMPL_WORDS=21``) and with ``TMPL_WORDS=4`` (lane 1,
SHA-224/256 only); CI suites ``cts_chain.21`` and ``cts_chain.4``. A stand-in for the
controller, the padding unit and the squeeze unit takes the passes and message words under
random ready and sends the feedback after a random latency with random gaps, taking the next
pass while that feedback is still due (earlier than the controller does); every pass
descriptor and every message word (bytes, byte count, last flag, zero bytes) is compared with
a model written from the contract (``chain_model.py``), whose step outputs, and so the
feedback, come from hashlib / pycryptodome over ``prefix || T_i``. It also checks that no pass
or message word is offered when none is due, that ``fb_ready_o`` stays high, and that
``cts_ctrl_idle_o`` is low while a job is in flight and high in the cycle after its last
message word. For SHA-224/256 CHAIN jobs (direct feedback) the stand-in expects message words
for pass 0 only and a ``bb_patch`` pass, without words, for every later step; in the cycle after
each such take it applies ``bb_patch_o`` as the core's contract says (digest bytes of the
model's previous step output where ``fb_be`` is set, then counter window 0, then 1) to its image
of the block buffer, made from pass 0's message with marker bytes past the template, and
checks that the image then holds the model's T_i and that no byte past the template changed; it
also checks that the port holds still until the next take and that ``en`` is high exactly from
the cycle after the first ``bb_patch`` take until the cycle after a kill or the next start. The
bound checker ``hce_cts_chain_chk`` asserts the handshakes (held until taken except at a kill),
nothing offered after a kill, the message word format, the buffer's one-writer rule, the job
fits (a SHA-224/256 template streams and may exceed the buffer; a buffer of fewer than 8 words
takes SHA-224/256 jobs only) and ``bb_patch`` / ``bb_fb`` only on the steps of a SHA-224/256
CHAIN job that have them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - test_cts_chain_random
     - 60 random jobs (SHA-256, SHA-512 and SHAKE256 most often, every other algorithm too),
       random template lengths, counters of width 1..4 at one or two offsets, feedback of
       1..digest bytes at random offsets (overlaps included), step counts 1, 2, 3 and random.
   * - test_cts_chain_offsets
     - SHA-256, SHA-512 and SHAKE256 templates of the longest length: feedback at every
       offset for lengths 1, 8, 13 and the digest; the counter at every offset with every
       width; two counters one byte apart inside the feedback; counter and feedback on the
       last byte; a one-byte template.
   * - test_cts_chain_steps
     - steps 1, 2 and 255 for each of the three algorithms, the counter wrapping at its width.
   * - test_cts_chain_hmac
     - the outer message of every SHA-2 algorithm, with chain jobs in between.
   * - test_cts_chain_kill
     - 40 kills at random points (template load, pass offered, message, feedback, HMAC
       waiting), each followed by a clean job.
   * - test_cts_chain_latency
     - 15-step chains with every ready high (a SHA-512 one with feedback at byte 24 and a
       fixed 12-cycle feedback delay): every word in the earliest cycle (take + 1, previous
       word + 1, a held word last feedback word + 1); words sent while feedback is due and
       words held both occur (``TMPL_WORDS=21``); the SHA-256 chain's ``bb_patch`` passes are
       taken every second cycle.

Results of this release (direct feedback): ``TMPL_WORDS=21`` 6 tests pass (latency: 682
words, 504 held, 84 sent while feedback was due; 13 patches, take-to-take gap 2);
``TMPL_WORDS=4`` 6 tests pass (random: 60 jobs, 317 passes; offsets: 647 jobs, 1,312 passes;
steps: 516 passes; hmac: 11 jobs; kill: 40 kills). A one-line fault of the patch port, counter
window 1 never enabled, fails 5 of the 6 ``TMPL_WORDS=4`` tests (all but hmac). The fault runs
of the squeeze feedback path listed next were made on the previous release (SHA-224/256 chains
then also fed back through the squeeze unit) and were not repeated.

Earlier results (squeeze feedback for every algorithm): ``TMPL_WORDS=21`` 6 tests pass
(random: 60 jobs, 399 passes; offsets: 1,554 jobs, 3,135 passes; steps: 774 passes; hmac: 29
jobs; kill: 40 kills; latency: 675 words, 378 held, 126 sent while feedback was due). Two
one-line faults of the feedback hold, run against the whole ``TMPL_WORDS=21`` set, are caught
by all 6 tests: the hold only at the last word, and the hold one word late (from word ``fb_off
/ 8 + 1``); they were run before the bypass was added. One-line faults run against the whole
set: the counter ranges applied in the other order (4 tests fail) and the counter not stepped
(6 fail) are caught; the feedback write not dropped in a kill cycle survives and is equivalent
(the write lands in a buffer that every later job overwrites before it reads it: a CHAIN job
loads its whole template, an HMAC job its whole digest, and no later job starts in that
cycle). A clip of the feedback byte enables to the bytes still due also survived (the squeeze
unit sends exactly fb_len bytes) and was removed from the RTL.

In the cluster: ``hce_cluster_cts`` instantiates one unit per lane (lane 0 with ``TMPL_WORDS``
= ``BLK_WORDS``, lane 1 with 4, SHA-224/256 only) and passes ``bb_patch_o`` to the core's
``bb_patch_i``; the controller's pass sequence (``bb_patch`` and ``bb_fb`` passes), the output
mux's feedback routing and the ``to_cts`` template path are the cluster's (see
:doc:`cluster`). CHAIN and HMAC jobs run at the cluster level (``make -C dv/unit/cluster``,
``test_cluster_chain``, ``test_cluster_mac``) and at the top level in the default set
(``test_chain``, ``test_chain_faults``, ``test_cts_ctx_invalid``, ``test_chain_perf``,
``test_chain_perf_var``, ``test_hmac``, ``test_mac_sessions``) on both configurations.

Template buffers. Lane 1's buffer is 4 words instead of 8 (256 flops and their byte enables
and word selects fewer): a SHA-224/256 CHAIN template streams through, and the block buffer
keeps step 0's image for the later steps, so the only thing lane 1 buffers is an HMAC inner
digest. Lane 0 keeps 21 words for the SHA-384/512 and Keccak templates, which still take the
squeeze feedback; sharing one buffer between the lanes or moving it into a RAM was not done
(the lane-0 buffer is written by the feedback rotate and read by the counter patch in the
same cycle, one stage each).
