Chain sequencer (hce_cts_chain)
===============================

One per cluster lane, eclk domain. It runs the message side of a CHAIN job (the
hash-based-signature inner loop of the requirements: one hash iterated up to 255 times over a
caller-supplied one-block template with a step counter and the previous step's output patched
in) and echoes the inner digest of an HMAC job as the message of its outer pass. The cluster
controller runs the passes on the core (CORE_INIT, the midstate restore, the padding start, the
blocks and the DIGEST of the last pass); this unit supplies the pass descriptors, the message
of pass 0 and the block-buffer patch of every later pass. The contract is the section "Chain,
tree, key and MAC channels" of :doc:`../interfaces` (Descriptor rules / CHAIN, Inside the
cluster); this page refines it.

Every CHAIN job, of every algorithm, takes the direct feedback path (below): its template
streams through the unit into the padding unit once, and the core patches the step output
into the block-buffer image for every later step. No CHAIN byte is buffered here. Parameter
``TMPL_WORDS`` sets the digest buffer of the HMAC outer message: 8 words on lane 0 (a SHA-512
digest) and 4 on lane 1, which runs only SHA-224/256 (a SHA-256 digest). It is checked at
elaboration (4 to 8 words); the bound checker asserts that a unit of fewer than 8 words takes
SHA-224/256 jobs only.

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
       byte 0, zero above ``nbytes``, ``last`` on the final word. Ready in the cycle a word
       of pass 0's message loads into the output register: the word streams through.
   * - ``cts_ctrl_pass_valid_o``, ``ctrl_cts_pass_ready_i``, ``cts_ctrl_pass_o``
     - one ``hce_cts_pass_t`` per step: ``init`` PASS_INIT_RESTORE for step 0, PASS_INIT_MID
       for every later step (the core's midstate store holds the restored midstate; the
       cluster turns a PASS_INIT_MID into a restore when that store fails its parity check,
       cluster page, Midstate check: the pass's CORE_INIT still applies the patch, before the
       restore rewrites H or the state); ``last`` for step ``steps - 1``; ``fb_bytes`` =
       fb_len; ``msg_len`` = tmpl_len; ``bb_patch`` for every step after the first (no
       message, no padding start: the pass's CORE_INIT patches the block buffer), ``bb_fb``
       for every step before the last (no DIGEST: the output stays in H or the state for the
       next step's patch). Pass 0 is offered two cycles after the start, a ``bb_patch`` pass
       two cycles after the previous take (after pass 0: once its last word has
       transferred); the controller takes a ``bb_patch`` pass only after the previous step's
       block was captured.
   * - ``cts_pad_valid_o``, ``cts_pad_ready_i``, ``cts_pad_word_o``
     - the message of pass 0 (CHAIN: T_0, ``msg_len`` bytes) or of the HMAC outer pass (the
       digest, ``digest_bytes`` bytes), 8 bytes per word, ``nbytes`` = the length mod 8 (or
       8) and ``last`` on the final word, zero above ``nbytes``.
   * - ``fb_valid_i``, ``fb_ready_o``, ``fb_word_i``
     - squeeze DATA words of the lane's fb commands (bytes from byte 0, ``nbytes`` valid):
       ``digest_bytes`` of an HMAC inner pass (a CHAIN job has none). ``fb_ready_o`` is
       always high: words that arrive after a kill, or when none is due, are taken and
       dropped, so the squeeze unit never stalls on this port.
   * - ``bb_patch_o`` (``hce_bb_patch_t``)
     - registered, to the core: ``en`` from the cycle after the first ``bb_patch`` take until
       the cycle after a kill or the next start; ``fb_be`` (message bytes fb_off ..
       fb_off + fb_len - 1 of up to 168) and ``fb_off`` from the start; the two counter
       windows (4-byte unit ``ctr_off / 4``, byte enables and bytes of the counter of the
       pass taken last, big-endian from byte ``ctr_off mod 4`` of the 8-byte window) from
       each ``bb_patch`` take, held until the next take.
   * - ``cts_ctrl_idle_o``
     - no job, or the job's last pass taken and its whole message transferred.

Operation
---------

Direct feedback (every CHAIN job). The start loads the job fields and the counter
(``ctr_start``) and offers pass 0 (PASS_INIT_RESTORE, ``bb_fb`` unless it is the only step).
When the controller takes it, the template words stream from the sequencer through the counter
patch into the output register, so the padding unit builds step 0's block image: T_0, the
padding and the length (SHA-2) or the pad10*1 with the domain bits (Keccak). The counter patch
replaces the byte at position p = 8w + b of word w by counter byte p - ctr_off0 when
0 <= p - ctr_off0 < ctr_width, and by counter byte p - ctr_off1 when ctr_off1 is not 0xFF and
0 <= p - ctr_off1 < ctr_width; counter byte k is byte ``ctr_width - 1 - k`` of
``(ctr_start + i) mod 2^(8 ctr_width)`` (big-endian). Where the two counter ranges overlap,
ctr_off1's bytes are used (the contract writes the counter at ctr_off0 and then at ctr_off1).
The counter steps after pass 0's last word.

Every later pass is a ``bb_patch`` pass with PASS_INIT_MID and no message: its take loads the
counter windows of its counter ``ctr_start + i`` into ``bb_patch_o`` and steps the counter, and
the controller's CORE_INIT for that pass makes the core write into the lane's block image the
first fb_len bytes of step i - 1's output at fb_off and then the counter bytes at ctr_off0 and
ctr_off1 (counter bytes win), before H or the state loads from the midstate store. The step
output is the lane's H0..H7, big-endian (SHA-224/256: the lane's half; SHA-384/512: the 64-bit
words; the digest is their first bytes), or Keccak state lanes 0..7 (the first 64 bytes of the
squeeze, little-endian per lane, as the squeeze unit sends them); fb_len is at most 64 for
every algorithm. The image stays in the block buffer between the steps: nothing else writes a
SHA-224/256 lane's half while its job runs, and a 64-bit or Keccak job owns the whole core
(both lanes; the padding unit is idle for the lane). The template bytes outside the feedback
never change, so the image is T_i with its padding: the pass runs one CORE_BLOCK. The
controller takes a ``bb_patch`` pass only after the previous pass's block was captured, so the
core has applied the previous counter windows before they change. The job is done once its last
pass is taken; the last pass's DIGEST is the job's output.

HMAC outer message. The start (op OP_HMAC) waits for the inner digest: ``digest_bytes`` bytes
of feedback at offset 0, without a counter; squeeze word j is written whole into buffer word j.
Once the last word is in, the digest is streamed once as the outer pass's message, whenever
the padding unit takes it. No pass descriptor is offered (the controller runs the inner and
outer passes itself).

Kill. The state returns to idle, the output register and a feedback word of the kill cycle are
dropped; the buffer keeps stale bytes, which no later job reads: an HMAC job writes its whole
digest before its message, and bytes past a message's length are never sent (the output
clears the bytes at and above ``nbytes``).

Per-step budget (direct feedback)
---------------------------------

The chains target of the requirements is 16 SHA-256 chains of 15 steps in 2,500 eclk on 8
lanes (4 cores, two lanes each): 30 steps per lane, 83 eclk per step with everything in. The
design takes the direct feedback path: for a SHA-224/256 CHAIN job the padding unit builds the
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

Job head: traced cycle budget
-----------------------------

The per-step budget above is the step loop. A job adds its head (the job's handshake into the
cluster to its first CORE_BLOCK) and its tail (last CORE_BLOCK to its STATUS word), and the
next job on the core starts 3 eclk after that STATUS word (the lane's release). The targets
leave, per 15-step job, SHA-512 92 x 15 - 14 x 87 = 162 eclk and SHAKE256 32 x 15 - 14 x 25 =
130 eclk for head, tail and gap together.

Traced (``hce_chain_trace.py``, printed as the ``_head_trace`` lines of
``test_chain_perf_var`` and ``test_chain_shake_perf`` in ``make -C dv/top perf``; medians
over the cores of the first and of the later jobs of each core, eclk after the job
handshake), Datacenter-RoT, on the release before the two changes below:

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Event
     - SHA-512 job 0
     - SHA-512 later jobs
     - SHAKE256 job 0
     - SHAKE256 later jobs
   * - template read command taken / first template beat
     - 1 / 55
     - 1 / 38
     - 1 / 52
     - 1 / 34
   * - padding start, pass 0 taken / restore requested
     - 2 / 4
     - 2 / 4
     - 2 / 4
     - 2 / 4
   * - restore done (11 READs SHA-512, 28 Keccak: metadata, two count words, state)
     - 48
     - 53
     - 114
     - 121
   * - first / last template word into the padding unit
     - 56 / 66
     - 54 / 64
     - 115 / 121
     - 122 / 128
   * - block image complete (block-ready) / first CORE_BLOCK
     - 73 / 74
     - 71 / 72
     - 133 / 134
     - 140 / 141
   * - tail: last CORE_BLOCK to STATUS (last block included)
     - 122
     - 122
     - 61 (41 in ``test_chain_shake_perf``)
     - 61

Two causes, both on the head: (1) the padding of step 0 waits for the whole restore (the lane's
padding is held until the restore is done), although it needs only the restored byte count;
(2) every job restores the midstate, and the four cores start their jobs in the same cycles
(the layouts place them with the engine disabled, and the jobs of a round end together), so
four restores of the one slot share the context store, which serves the cores' requests word
by word in turn: every core's restore ends near 4 x 28 = 112 cycles (Keccak) or 4 x 11 = 44
(SHA-512) after it starts. Budget per job before the changes: SHA-512 head 72, tail 122 - 86
= 36 after the last block, gap 3: 72 + 122 + 3 = 197 against 162; SHAKE256 (the
``test_chain_shake_perf`` layout, two jobs per core) 132 + 41 + 3 = 176 against 130.

Changes of this release (cluster page, Midstate check and Kept midstate):

* (withdrawn) the padding lane of a SHA-384/512 or Keccak CHAIN job ran once its midstate
  restore had written the byte count; it tripped the cluster checker's ``a_no_write_ready``
  and the padding lane is held for the whole restore again (cluster page, Padding during a
  midstate restore); the save/restore engine's count-written output is removed;
* a SHA-384/512 or Keccak CHAIN job that ends normally leaves its midstate in the core's
  midstate store, and the next CHAIN job of the same slot and algorithm on that core (the
  dispatcher places it there) starts from it without a restore.
  The kept midstate is zeroed when it is released: before any other job starts on the core
  (a release CORE_CLEAR of both halves; the job waits a few cycles for it), after a kill of
  the job that would use it, and after 256 idle cycles without a job offered (the job had no
  successor); cluster page, Release of the kept midstate.

The floor that is left: a later job's head is at least its template read (38 eclk after the
handshake at 20-cycle memory) plus the padding of one block (11 words for the 86-byte SHA-512
template and its length, 17 for a SHAKE256 rate block) and the CORE_BLOCK start: about 56
(SHA-512) and 53 (SHAKE256). With the tail (122 eclk with the last block) and the gap of 3
unchanged, SHA-512 keeps at least 56 + 122 + 3 = 181 eclk per job against its 162: the SHA-512 target needs the next job's
template read overlapped with the previous job's tail, or a shorter tail (the DIGEST, 64 output
bytes, CORE_CLEAR and STATUS word after the last block), neither built. Measured figures are in
Results.

Microarchitecture
-----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Function
   * - State
     - IDLE, OFFER (pass descriptor), SEND (message words), FB (HMAC: the inner digest before
       the message); the count of passes still to run after the current one, the pass 0 and
       HMAC flags, the digest-due flag. Reset asynchronously.
   * - Digest buffer
     - ``TMPL_WORDS`` x 64-bit flops, one enable per word, written by an HMAC digest word at
       the write pointer; read by a ``TMPL_WORDS``-to-1 word select.
   * - Message output stage
     - the sequencer's template word (CHAIN) or the buffer word at the read pointer (HMAC),
       the counter patch (per byte two 9-bit subtractions against the counter offsets, a
       compare with ``ctr_width`` and a 4-to-1 select of the registered big-endian counter
       bytes) and the byte count into the output register, one stage. The first word of pass
       0 loads in the cycle the controller takes the pass (a pass is offered only once its
       counter bytes are registered), the others while the output register is empty or
       transferring and the sequencer offers a word.
   * - Counter
     - ``ctr_q`` (32 bits) and its four big-endian bytes for the job's width, registered
       whenever no message is being sent: the count changes after pass 0's last word loads
       (or at a ``bb_patch`` take), and the next pass is not offered in the cycle after (so
       at least two cycles later).
   * - Patch register
     - ``hce_bb_patch_t`` flops: the feedback byte mask (168 compares of the byte position
       against fb_off and fb_off + fb_len, at the start) and per counter the window's 4-byte
       unit, 8 byte enables and 8 bytes (a 4-to-1 select of the registered counter bytes per
       byte) at a ``bb_patch`` take. The core's patch logic reads only these flops and its
       own H or state.

Latency and throughput
----------------------

A taken pass 0's first message word is on ``cts_pad_word_o`` in the cycle after the take, then
one word per cycle while ``cts_pad_ready_i`` is high and the sequencer delivers them. Pass 0 is
offered two cycles after the start; a ``bb_patch`` pass two cycles after the previous take (the
first one once pass 0's last word has transferred, two cycles after it loaded). The HMAC
message starts two cycles after the last digest word. ``test_cts_chain_latency`` checks with
every ready high that every message word comes in the earliest cycle these rules allow and that
``bb_patch`` passes are taken every second cycle.

For the chains target of the requirements (16 SHA-256 chains of 15 steps in 2,500 eclk on 8
lanes: 83 cycles per step) the loop of one step is the budget above (71 eclk per paired step).
Measured figures are in Results.

Results
-------

``make -C dv/top perf`` on Datacenter-RoT (20-cycle memory, no backpressure; engine-side eclk
from the first CHAIN dispatch to the last STATUS word, per step per lane used; the timeline
line of each run gives the medians of the head, dispatch to the first CORE_BLOCK, the step
loop, CORE_BLOCK to CORE_BLOCK, and the tail, last CORE_BLOCK to STATUS):

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Run (test)
     - before (squeeze feedback)
     - direct feedback
     - step loop; head; tail
   * - 16 SHA-512 chains of 15 steps, 86-byte template, 64 feedback bytes at 22
       (``test_chain_perf_var``)
     - 7,201 eclk, 120.0 per step per lane
     - 5,658 eclk, 94.3 (target 92: missed)
     - 87 (the budget); 72; 122 (the last block's 86 included)
   * - 16 SHAKE256 chains of 15 steps, 54-byte template (``test_chain_perf_var``)
     - 3,684, 61.4
     - 2,209, 36.8
     - 25; 141; 61
   * - 8 SHAKE256 chains of 15 steps (``test_chain_shake_perf``)
     - 1,790, 59.7
     - 1,055, 35.2 (target 32: missed)
     - 25 (the budget); 132 (106 to 136); 41
   * - 16 SHA-256 chains of 15 steps (``test_chain_perf``, target 2,500)
     - 2,373
     - 2,373
     - 71 paired, unchanged

With the two head changes (Job head, above), ``make -C dv/top perf`` on Datacenter-RoT, same
layouts. The padding release during the restore was withdrawn afterwards (it tripped the
cluster checker's ``a_no_write_ready``; cluster page): with the kept midstate alone the same
runs give SHA-512 5,586 eclk (93.1, missed), 16 SHAKE256 chains 1,933 (32.2) and 8 SHAKE256
chains 975 (32.5, missed: each core's first job waits for its restore, head 132 median):

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run (test)
     - padding during the restore only
     - and the midstate kept on the core
     - head (medians), tail
   * - 16 SHA-512 chains (``test_chain_perf_var``), target 92
     - 5,607 eclk, 93.5
     - 5,586 eclk, 93.1 (missed)
     - first job 74, later jobs 57 (no restore); tail 117
   * - 16 SHAKE256 chains (``test_chain_perf_var``)
     - 2,139, 35.6
     - 1,917, 31.9
     - first job 118, later jobs 52 to 55; tail 56
   * - 8 SHAKE256 chains (``test_chain_shake_perf``), target 32
     - 1,019, 34.0
     - 957, 31.9 (met)
     - first job 118, second job 52; tail 38
   * - 16 SHA-256 chains, feedback at byte 0 / at the end (``test_chain_perf_var``)
     - 2,354 / 2,354 (the padding released for SHA-224/256 lanes too, since withdrawn)
     - 2,372 / 2,372 on the final RTL (SHA-224/256 chains keep no midstate and their padding
       waits for the whole restore, as before this release)
     - 71 paired step loop

SHAKE256 meets its target. SHA-512 misses it by 1.1 eclk per step (66 eclk per core over four
jobs): a later job's head is now its template read (the first beat 38 eclk after the job's
handshake at 20-cycle memory), the padding of the 86-byte template and its length (39 to 56)
and the CORE_BLOCK start (57), and the tail after the last block is 31 eclk (DIGEST, 64 output
bytes, CORE_CLEAR, STATUS word), so a job takes 57 + 14 x 87 + 117 + 3 = 1,395 eclk against
1,380. What is left: the next job's template read and padding overlapped with the previous
job's last block and tail (the dispatcher offers a lane's next job only after its STATUS word),
or a shorter tail; neither is built. The first job of each core still restores through the
shared context store (head 74 SHA-512, 118 SHAKE256), but its padding now runs during the
restore. On Secure-boot (``make -C dv/top perf CFG=secure_boot``, measured on this release's
RTL before the TREE hold was restored, which does not touch CHAIN jobs): SHA-512 16 chains
21,914 eclk, 91.3 per step (unchanged: its head, 48, was already the template read), SHAKE256 2
chains 868 eclk, 28.9 per step (was 893), 16 chains 7,068, 29.4 (was 7,249).

Before this release's head changes, the step loops were the budget's (87 and 25 eclk) but the
per-job head and tail were not, on
Datacenter-RoT: a SHA-512 chain job of 15 steps spends 72 + 122 - 86 = 108 eclk outside its
step loop against the 75 that the 92-eclk target leaves, a SHAKE256 job 132 + 41 - 24 = 149
against 105. The same runs on Secure-boot (``make -C dv/top perf CFG=secure_boot``, one core,
the jobs one after the other) meet both targets: SHA-512 21,914 eclk for 16 chains, 91.3 per
step (head 48, tail 99); SHAKE256 2 chains 893 eclk, 29.8 per step (head 61, tail 34), and 16
chains 7,249, 30.2. The difference is the head: on Datacenter-RoT the four cores start their
jobs in the same cycles (the layouts place them with the engine disabled, and every job of a
round ends together), and their first passes restore the midstate (SHA-512 10 words, Keccak 27:
metadata, count, 25 lanes) through the one context store in turn, while step 0's padding waits
for its lane's restore (traced, Job head above).

Timing
------

eclk 2.5 ns at the ASAP7 slow corner. The counter patch is one stage, with registered controls
(counter bytes, offsets) and registered outputs (message word, patch register).
``syn/synth_unit.sh hce_cts_chain rtl/cluster/cluster.f eclk`` (Yosys for ASAP7 RVT, slow
corner, OpenSTA, before placement, every port delayed by 20 % of the period; the lane-1
configuration through a wrapper module that sets ``TMPL_WORDS`` = 4, since the script takes no
parameters; the wrapper is not part of the project), the previous release (template buffer of
21 words with the feedback rotate, hold and bypass) against this one, same script and machine:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Lane
     - before
     - this release
   * - lane 0 (``TMPL_WORDS`` 21, now 8)
     - 15,801 cells (1,737 flops), 2,057 um2, worst setup slack +1,038 ps
       (``fb_word_i`` to ``seq_cts_ready_o``), hold +64 ps
     - 6,244 cells (1,005 flops), 863 um2, +1,151 ps (``ctrl_cts_pass_ready_i`` to
       ``seq_cts_ready_o``), hold +75 ps
   * - lane 1 (``TMPL_WORDS`` 4)
     - 5,625 cells (639 flops), 726 um2, +1,101 ps, hold +64 ps
     - 4,688 cells (644 flops), 617 um2, +1,224 ps, hold +77 ps

The two units lose 10,494 cells and 1,303 um2 together. Most of lane 0's remaining flops are
the patch register (168 feedback byte enables, the two counter windows); lane 1 keeps only the
64 enables a SHA-224/256 block can use. The core's patch grows by more than that (the wide
shift, :doc:`core`, Midstate), so the cluster as a whole grows; ``make synth-core`` and
``make cluster-area`` were not run on this release. Inside the cluster the pass ready comes
through the controller's grant; those paths are the cluster's synthesis run's.

Verification
------------

dv/unit/cts_chain (cocotb, Verilator, assertions on, random initial state), run as
``make -C dv/unit/cts_chain`` (lane 0, ``TMPL_WORDS=8``) and with ``TMPL_WORDS=4`` (lane 1,
SHA-224/256 only); CI suites ``cts_chain.8`` and ``cts_chain.4``. A stand-in for the
controller, the padding unit and the squeeze unit takes the passes and message words under
random ready and sends the HMAC digest after a random latency with random gaps; every pass
descriptor and every message word (bytes, byte count, last flag, zero bytes) is compared with
a model written from the contract (``chain_model.py``), whose step outputs come from hashlib /
pycryptodome over ``prefix || T_i``. It also checks that no pass or message word is offered
when none is due, that ``fb_ready_o`` stays high, and that ``cts_ctrl_idle_o`` is low while a
job is in flight and high in the cycle after its last message word. For every CHAIN job the
stand-in expects message words for pass 0 only and a ``bb_patch`` pass, without words, for
every later step; in the cycle after each such take it applies ``bb_patch_o`` as the core's
contract says (output bytes of the model's previous step where ``fb_be`` is set, then counter
window 0, then 1) to its image of the block, made from pass 0's message with marker bytes past
the template (168 bytes), and checks that the image then holds the model's T_i and that no
byte past the template changed; it also checks that the port holds still until the next take
and that ``en`` is high exactly from the cycle after the first ``bb_patch`` take until the
cycle after a kill or the next start. The bound checker ``hce_cts_chain_chk`` asserts the
handshakes (held until taken except at a kill), nothing offered after a kill, the message word
format, the job fits (a CHAIN template of 1..168 bytes; an HMAC digest in the buffer; a buffer
of fewer than 8 words takes SHA-224/256 jobs only), ``bb_patch`` / ``bb_fb`` only on the steps
of a CHAIN job that have them, and the patch port still between two takes.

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
     - 40 kills at random points (pass offered, message, patch passes, HMAC waiting), each
       followed by a clean job.
   * - test_cts_chain_latency
     - 15-step SHA-256, SHA-512 and SHAKE256 chains with every ready high and the longest
       templates, a SHA-512 chain with the feedback at byte 24, an HMAC outer message: every
       word in the earliest cycle (take + 1, previous word + 1, the HMAC message two cycles
       after its last digest word); ``bb_patch`` passes taken every second cycle.

Results of this release: ``TMPL_WORDS=8`` 6 tests pass (random: 60 jobs, 409 passes, 272
message words; offsets: 1,554 jobs, 3,135 passes; steps: 9 jobs, 774 passes; hmac: 31 jobs;
kill: 40 kills; latency: 60 words, all in the earliest cycle, 52 patches, take-to-take gap 2);
``TMPL_WORDS=4`` 6 tests pass. The one-line fault runs of the earlier releases (counter window
1 never enabled; the counter ranges in the other order; the counter not stepped) were not
repeated on this release.

In the cluster: ``hce_cluster_cts`` instantiates one unit per lane (lane 0 with ``TMPL_WORDS``
= 8, lane 1 with 4, SHA-224/256 only) and passes ``bb_patch_o`` to the core's ``bb_patch_i``;
the controller's pass sequence (``bb_patch`` and ``bb_fb`` passes) and the ``to_cts`` template
path are the cluster's (see :doc:`cluster`). CHAIN and HMAC jobs run at the cluster level
(``make -C dv/unit/cluster``, ``test_cluster_chain``, ``test_cluster_mac``,
``test_cluster_mid_parity``) and at the top level (``test_chain``, ``test_chain_faults``,
``test_chain_faults_wide``, ``test_midstate_parity``, ``test_cts_ctx_invalid``,
``test_chain_perf``, ``test_chain_perf_var``, ``test_chain_shake_perf``, ``test_hmac``,
``test_mac_sessions``).

Template buffers. With every CHAIN template streamed, the buffers hold only the HMAC inner
digest: 8 words on lane 0 (a SHA-512 digest), 4 on lane 1. Sharing one buffer between the
lanes would save at most the 4 words of lane 1 and needs an arbiter for two HMAC outer passes
at once; a RAM behind the technology wrapper would cost a read cycle on the outer message for
8 words of flops. Neither was done.
