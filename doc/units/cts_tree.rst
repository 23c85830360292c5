Tree sequencer (hce_cts_tree)
=============================

The tree sequencer runs the TREE jobs of one core cluster (eclk). It takes the job's template
from the lane's read stream, reads the leaves itself through the lane's sequencer, evaluates
the left-balanced tree of RFC 6962 section 2.1 with a node stack in leaf order, hands each
node to the cluster controller as a pass (template with the children, height and index patched
in), takes the node value back as the pass's feedback, and spills the oldest stack entries to
the caller's scratch buffer when the job's on-chip limit is reached. The contract with the
controller, the sequencer, the squeeze unit and the output mux is in :doc:`../interfaces`,
section "Chain, tree, key and MAC channels" (Descriptor rules / TREE, Inside the cluster,
Spill bus path); the types are in ``hce_pkg`` and ``hce_cluster_pkg``.

A tree runs on lane 0 only, with the core's other lane idle. The architecture's aim of keeping
both lanes of a SHA-256 core busy with independent nodes of one tree is not built in this
release: every pass of a tree goes through lane 0, one after the other.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_cts_tree``
     - top level: job registers and limit, pass descriptor, slot pool (free bitmap, lowest
       free slot first), feedback path, error and idle, the sub-units and their wiring
   * - ``hce_cts_tree_ctl``
     - stack controller: stack map per depth (slot, height, first leaf, spill sequence),
       depth, spilled and pushed counts, next-step decision (push, spill, fill, pass, root),
       the core's spill count and each fill's sequence number
   * - ``hce_cts_tree_rd``
     - leaf and fill read scheduler: leaf address accumulator, slot reservation, command
       register, return order, routing of the lane's words (template, leaves, fills)
   * - ``hce_cts_tree_msg``
     - template buffer (32 words) and pass-message builder: child reads, child aligner,
       merge of template, children, height and index
   * - ``hce_cts_tree_out``
     - output bursts: spill bursts (header and 8 words) and the one-leaf root
   * - ``hce_cts_tree_stack``
     - node-stack RAM (``hce_ecc_ram_2p``), port arbitration, injection gate, scrubber
       (``hce_scrub_ctl`` with the zeroing sweep after reset), read tags

Parameters: ``CORE_ID`` (0..3; the core field of the spill header) and ``STACK_ENTRIES``
(``TREE_STACK_ENTRIES``, 64 in both shipped configurations; a power of two from 32 to 256,
checked at elaboration). The RAM holds ``STACK_ENTRIES`` entries of 8 words of 64 bits (64
bytes, one spill burst), 512 words at 64 entries.

Ports
-----

As fixed by the contract: ``ctrl_cts_start_i``, ``ctrl_cts_job_i`` (``hce_cts_job_t``),
``ctrl_cts_kill_i``, ``tree_limit_i``; the pass channel ``cts_ctrl_pass_*``
(``hce_cts_pass_t``); ``cts_ctrl_done_o``; the lane's word stream ``seq_cts_*``; the read
commands ``cts_seq_cmd_*`` (``hce_cts_rd_t``); the pass message ``cts_pad_*``; the feedback
``fb_*`` (``hce_out_word_t`` DATA words); the output words ``cts_out_*`` (spill bursts and the
one-leaf root); ``cts_ctrl_err_o`` with ``cts_ctrl_err_status_o`` and
``cts_ctrl_err_detail_o``; ``cts_ctrl_idle_o``; the node-stack RAS points ``stack_inj_i``,
``stack_inj_fired_o``, ``stack_evt_o``, ``stack_scrub_i``, ``stack_scrub_valid_o``,
``stack_scrub_addr_o``. Signal-level rules of this unit:

* ``seq_cts_ready_o`` is always high: every word of the lane is taken (words of no job are
  dropped). ``fb_ready_o`` is high outside a pass's feedback (words are dropped there) and
  follows a 2-word feedback FIFO during it.
* ``cts_ctrl_err_o`` is a one-cycle pulse, at most one per job, with status ``ST_STACK_ECC``
  and the RAM word address ``{slot, word}`` of the uncorrectable word as detail.
* ``cts_ctrl_done_o`` pulses in the cycle the root's last DATA word of a one-leaf tree is
  taken.
* A kill drops ``cts_ctrl_pass_valid_o``, ``cts_pad_valid_o`` and ``cts_seq_cmd_valid_o`` in
  the cycle after it (the sequencer takes a command offered in the kill cycle and drains its
  data); an output burst that has been started is finished whole on ``cts_out``.

Stack evaluation
----------------

The controller steps through the contract's evaluation one step per cycle: push a leaf; while
the two top entries have equal heights, combine them; once every leaf is pushed, fold the
stack from the top. With ``n`` leaves there are ``n - 1`` passes and at most
``ceil(log2 n) + 1`` live entries (13 at 4,096 leaves); the stack map has 16 places.

* Stack map (flops, one place per stack depth): the entry's slot in the node-stack RAM, its
  height (a leaf 0), the first leaf it covers, and, once spilled, the spill sequence number of
  its burst. Depth, spilled entries and pushed leaves are counters; the entries below the
  spilled count are in the scratch buffer, the others on chip.
* A combine of the entries at depths ``d - 2`` (left) and ``d - 1`` (right) is one pass:
  height = left height + 1, index = left first leaf >> (left height + 1) (a shift), so the
  fold's nodes get the contract's height and index: their left subtree is always a whole
  power-of-two subtree.
* After a pass's feedback the next step is decided with it: when the parent combines at once
  with the on-chip entry below it, the pass is offered in the next cycle; every other step
  goes through the one-cycle decision.
* Pass descriptor: ``init`` = ``PASS_INIT_RESTORE`` for the first pass, ``PASS_INIT_MID``
  otherwise (SHA-2 and Keccak; cluster page, Midstate check); ``last`` when every leaf is pushed and the
  depth is 2; ``fb_bytes`` = node_len; ``msg_len`` = the template length. A pass is offered
  only once the previous pass's feedback is written (the contract's order) and the previous
  message has left.
* The feedback (node_len bytes, bytes above each word's count zeroed) is written into the
  left child's slot: by then the core has taken the whole message, so every read of that slot
  has been issued. The parent then replaces both children (depth - 1). The right child's slot
  goes back to the pool after its last read.
* Slot pool: a free bitmap of ``STACK_ENTRIES`` bits, the lowest free slot taken first (a
  priority encoder over flops, no RAM search); a fill reservation wins over a leaf
  reservation in the same cycle. At most 13 live entries, 4 prefetched leaves and one fill are
  held at once, so 32 slots never run out and no reservation waits for a slot being freed.

Leaf and fill reads
-------------------

The leaf reads are issued in leaf order as the contract says: one command of node_len bytes
per leaf at ``src_addr + j node_len``, the address kept in an accumulator (one adder). A leaf
read is issued only with a slot reserved for it and fewer than ``LEAF_AHEAD`` (4) leaves read
ahead of their push, so the words that come back are always taken and written into their slot
at once. The lane's words arrive in command order: first the template (the sequencer job's
own segment), written into the template buffer, then each command's words, routed by a
return-order queue (command kind and slot) to the command's slot, word by word. A fill (spill
read) is a command of node_len bytes at ``scratch_addr + 64 d`` with ``spill`` set and the
entry's spill sequence number; it goes first at the command register. Because every leaf read
ahead of it has room reserved, a fill queued behind leaf reads always gets its data.

The read DMA releases a spill read while ``(done - spill_seq) mod 256 < 128``. In a deep tree
at a small limit the left subtree's entry waits in the scratch buffer while the right subtree
spills and fills many times (800 leaves at limit 2: 143 later bursts; 4,096 leaves at limit 2:
1,023), so its own number would fall out of the 8-bit window and the read would be held for
ever. When the core's count is 128 or more past the entry's number (``(count - number) mod
256 >= 128``), the fill carries the current count instead: the entry's own burst is long
complete (a handful of bursts are in flight at most), and the read waits only for the bursts
still in flight.

No read is issued before the node-stack RAM has been zeroed after reset (512 cycles at 64
entries): a job started earlier waits for it; its template is taken into flops meanwhile.

Pass message
------------

On a pass start the message builder reads the left child's words and then the right child's
(ceil(node_len / 8) each) from the RAM, the first in the start cycle, against a 4-word FIFO
credit (a result goes straight to the aligner when the FIFO is empty), masks each child's last
word to its byte count, and packs both into one byte stream that starts at the byte phase of
child_off (the child aligner: a 16-byte holding register; a word leaves with 8 bytes, or with
the rest once every child word is in). The merge stage takes template word w and replaces the
child bytes of word w (a thermometer mask at the first and last child word), then the height
byte, then the four index bytes (the big-endian index shifted once per pass to the byte phase
of index_off, over two words): where the fields overlap, the index wins over the height and
the height over the children. Message words leave through an output register at one word per
cycle; the first word needing child bytes comes 4 cycles after the start, template words
before it from the next cycle.

Spill and fill
--------------

The limit is the smallest non-zero of the descriptor's stack_limit, ``tree_limit_i`` (sampled
at the start) and ``STACK_ENTRIES``, and at least 2; the 8-bit limits are compared in full
(9 bits), so a limit of 65 to 255 is the stack size and not its low ``SLOT_W + 1`` bits (130
is not 2, and a tree that fits on chip writes nothing to its scratch buffer). A leaf push that
finds as many on-chip entries as the limit first starts a spill burst of the oldest on-chip
entry (depth d):

* header: DATA, spill and spill_hdr set, ``data[ADDR_W-1:0] = scratch_addr + 64 d``,
  ``data[ADDR_W+1:ADDR_W]`` = CORE_ID, bits above zero; then 8 DATA words with spill set,
  nbytes 8: the entry's words from its slot and zero words after them, burst_end on the last;
  the slot is freed after its last read;
* the core's spill sequence (8 bits, from reset, wrapping) is bumped when the burst starts,
  and the entry keeps the bumped value: the number of spill bursts of the core up to and
  including its own, as the write DMA counts their BRESPs.

A combine whose left child is spilled (only the left can be: the top entry is always on chip)
first fills it back: a slot is reserved, the fill command issued, and the pass waits for the
fill's last word. Only pushes spill and only combines fill, so a burst is always started
before its entry's fill, and one burst runs at a time.

Spill sequence and kills: a burst started before a kill is finished and counted in the core's
sequence; no burst starts in the kill cycle itself (the spill step and the burst start are
dropped with the job), so a burst never begins after its job ended. The write DMA's
``spill_done_cnt`` stays in step only if every started burst reaches it whole; the output mux
must therefore pass a started spill burst on to the write DMA (or the write DMA count it) even
after the job's kill, else later fills of that core wait for a BRESP that never comes.

One-leaf tree
-------------

With leaf_count 1 there is no pass: the leaf is read into a slot and sent on ``cts_out`` as
DATA words with the job id (spill clear, node_len bytes, the last word's count, burst_end on
the last), then ``cts_ctrl_done_o``.

Node stack RAM and RAS
----------------------

One ``hce_ecc_ram_2p`` of ``STACK_ENTRIES x 8`` words (Hsiao SECDED on write, correction on
read, registered), word address {slot, word}. Write port: the lane's read words (always
granted), then feedback words, then the scrubber; read port: message reads, then burst reads,
then the scrubber. User reads and writes never meet on one word (slot reservation); the scrub
grants exclude the word of a user access in the same cycle, as in the context store. The
scrubber (``hce_scrub_ctl``, ``INIT`` = 1) first zeroes every word, so scrub reads of words no
job has written are clean; then it reads one word per ``interval`` cycles while enabled,
writes corrected words back unless a user write came in between, and reports an
uncorrectable word on ``stack_scrub_valid_o`` / ``stack_scrub_addr_o``. ``stack_evt_o`` is the
RAM's event of every read (user and scrub). Injection (``RAM_NODE_STACK``) flips the chosen
code bits of the next user write only, once per arm.

An uncorrectable word read for a pass, a spill burst or the root ends the job: one
``cts_ctrl_err_o`` (ST_STACK_ECC, word address); the unit starts no new step (a pass already
offered stays offered until taken) and waits for the controller's kill. A corrected word is
used as corrected.

Kill and idle
-------------

A kill returns the controller to idle, drops the command offered, the message, the pass
offered and the feedback expected, and takes and drops every later word of the lane and of
the feedback port; a burst started is finished. ``cts_ctrl_idle_o``: no job step running, no
message word or child read in flight, no command offered or outstanding in the return order,
no feedback buffered and no burst running.

A start comes only while the sequencer is idle (the checker asserts it). The controller pulses
the kill when a lane's job ends and may accept the lane's next TREE job in the same cycle, so a
start in a kill cycle belongs to the new job and wins over the kill in the stack controller,
the job flag and the read scheduler (the chain sequencer's rule as well); being idle, the
sequencer holds nothing of the ended job that the kill would still have to drop.

Throughput
----------

Measured by ``make -C dv/unit/cts_tree`` (``test_tree_perf``, figures in
``tree_perf.txt`` of the build folder) with the unit's core model: 68 eclk per SHA-256 block
plus 8 for the digest and squeeze after a pass's last message word, read latency 20 to 40,
no stalls. These are figures at the tree sequencer's ports with a modelled controller and
core; the cluster-level and top-level figures are not measured here.

.. list-table::
   :header-rows: 1

   * - Tree
     - eclk per node
     - core model per node
     - added by the tree sequencer
   * - 4,096 leaves, SHA-256, node_len 16, 54-byte template (one block per node)
     - 90.6
     - 76.0
     - 14.6
   * - 1,024 leaves, SHA-256, node_len 32, 65-byte template (two blocks per node)
     - 162.5
     - 144.0
     - 18.5

The added cycles per node are the feedback words (2 at node_len 16) and their write, the stack
steps (a pass that combines the new parent is offered 2 cycles after the last feedback word;
leaf pushes take one cycle each), the 4 cycles from a pass taken to its first message word
when the children start in word 0 (RAM read in the take cycle, result register, aligner,
output register), and the message words themselves (7 at 54 bytes; the core model counts its latency
from the last one). Lane 1 idles during a tree; running
independent nodes on it is the way to hide these cycles.

Checks
------

``dv/assert/hce_cts_tree_chk.sv``, bound into every ``hce_cts_tree`` by
``hce_cts_tree_bind.sv``: pass, message and command channels held with a stable payload until
taken or killed; output words held across a kill (``hce_hs_chk``); the word stream always
taken; command lengths 1..64 and message byte counts; at most 13 live entries, the top entry
never spilled, on-chip entries within the limit; a fill only with a spilled entry and only of
a burst already started (``spill_seq_ok`` against the core's count); reservations of free
slots only, one per cycle; burst and message starts only on an idle sub-unit; a job start only
when idle; no user read and write of one RAM word in a cycle; one error report per job.

Tests
-----

``dv/unit/cts_tree`` (cocotb, Verilator, the checker bound, random initial state): Python
models of the lane's sequencer and read DMA (template first, commands in order, random
latency, gaps and command stalls, spill reads held until ``spill_seq_ok``), of the controller,
padding unit, core and squeeze (pass descriptors and messages with random stalls, hashlib over
prefix and message, feedback after a latency) and of the output mux and write DMA (random
backpressure, spill bursts written to a scratch memory and counted after a random BRESP
delay). Expected roots come from ``tree_model.py``, the contract's recursive definition
written independently of the stack evaluation.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_tree_sizes``
     - 1, 2, 3, 5, 7, 8, 16, 33 leaves, SHA-256, node_len 16, 24, 32, random template lengths,
       offsets, source and scratch addresses, zero- and one-block prefixes
   * - ``test_tree_algs``
     - SHA-512, SHAKE256 and SHA-256 with node_len 16 to 64, the longest templates the decode
       allows, overlapping height and index offsets
   * - ``test_tree_spill``
     - limits 2, 3 and 4 from stack_limit, tree_limit_i or both, a limit of 1 taken as 2,
       trees of 5 to 100 leaves, slow BRESPs and slow spill reads; burst layout, scratch
       addresses, sequence numbers, as many fills as spills
   * - ``test_tree_spill_wrap``
     - an 800-leaf SHA-256 tree at limit 2 (399 spills): a fill whose entry is 143 bursts old
       carries the core's current count and is released; root, counts and every fill's
       sequence number checked
   * - ``test_tree_limit_wide``
     - stack_limit and tree_limit_i of 65 to 255 (bit 7 set among them) alone, together and
       with a small other limit: no spill burst while the tree fits the 64-entry stack, spill
       when the small limit stands
   * - ``test_tree_ecc``
     - one-bit injection into a leaf and a feedback word (corrected, root right); two-bit
       injection found by a pass read, a spill-burst read and the root read (one error,
       ST_STACK_ECC, the event's address), the scrub report of the word left in the RAM;
       clean jobs after each, and with the scrub running
   * - ``test_tree_kill``
     - 24 kills at random points of jobs of 2 to 40 leaves with and without spill, feedback
       still arriving after some; idle, bursts finished, the next job right
   * - ``test_tree_kill_spill``
     - 8 jobs at limit 2 killed in the very cycle a spill burst would start: no burst of the
       killed job starts in or after the kill cycle, the spill count equals the bursts seen,
       the next job right
   * - ``test_tree_start_kill``
     - 10 jobs of 1 to 24 leaves (with and without spill, SHA-256 and SHAKE256), each started
       in the cycle of the previous job's end kill: every root right, idle after each
   * - ``test_tree_random``
     - 60 jobs of random algorithm, size (1 to 70 leaves), node_len, template, offsets,
       prefix, limit, stall and latency settings; random kills, one-bit injections and scrub
   * - ``test_tree_perf``
     - the two throughput figures above
   * - ``test_tree_seq`` (``TB=seq``)
     - ``hce_seq`` and ``hce_cts_tree`` together (``hce_cts_tree_tb_top``, lane 0 connected
       as in the cluster) with a read-DMA model: the template segment and the tree reads
       through the sequencer's command register (stream, job id, spill fields checked), no
       word to the padding unit; trees of 1 to 33 leaves with SHA-256, SHA-512, SHAKE256 and
       spill; bus and ECC poison in the template, a leaf read and a read after a spill,
       answered with a kill; kills at random points; both units idle after each

Run: ``make -C dv/unit/cts_tree BUILD_DIR=<folder>`` (11 tests) and ``make -C dv/unit/cts_tree
BUILD_DIR=<folder> TB=seq`` (1 test), all passing, about 45 s and 1 s of simulation; in
``make test`` as the suites ``cts_tree.tree`` and ``cts_tree.seq``. ``dv/unit/cluster``
(both widths) passes with the sequencer change. After the stack controller was split out into
``hce_cts_tree_ctl`` (no change of behaviour): ``make lint``, ``make elab``, both runs above
with the same simulated times per test as before, ``dv/unit/cluster`` (AXI_DATA_W=128, 19
tests) and the top-level ``test_tree``, ``test_tree_spill`` and ``test_tree_stack_ecc``
(datacenter_rot) pass; the synthesis figures below were not measured again after it. The
cluster instantiates the unit on lane 0 (``hce_cluster``, ``u_cts_tree``); the top-level
default set runs ``test_tree``, ``test_tree_spill``, ``test_tree_stack_ecc``,
``test_cts_ctx_invalid`` and ``test_tree_perf`` on both configurations.

Synthesis and timing
--------------------

``syn/synth_unit.sh hce_cts_tree rtl/cluster/cluster.f,rtl/core/core.f eclk`` with
``SYN_RAM_MACROS=1`` (the node-stack RAM kept as one macro), defaults CORE_ID 0 and
STACK_ENTRIES 64, OpenSTA at the ASAP7 RVT slow corner before placement, eclk 2,500 ps, 500 ps
on every input and output (the flow of ``make synth-core``; there is no make target of its own):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 26,985 (4,457 flops: the 32-word template buffer is 2,048 of them), one RAM macro
       (512 x 72), area 5,214 um2 with the macro
   * - setup
     - WNS 0 ps, TNS 0 ps; worst slack +1,038 ps (``seq_cts_valid_i`` to
       ``stack_inj_fired_o``, an input-to-output path through the injection gate)
   * - worst register endpoints
     - +1,255 ps (the RAM's write data: a sequencer word through the write-port mux and the
       SECDED encoder), from the input ports (500 ps input delay)
   * - hold
     - worst slack +17.2 ps

Not measured: timing after placement and routing, the fast corner.

Sequencer changes
-----------------

``hce_seq`` serves the tree sequencer (the sequencer section of :doc:`cluster` describes the
unit): the job field ``to_cts`` (registered per lane at the start) sends the lane's words to
``seq_cts_*`` instead of the padding unit; ``cts_seq_cmd_*`` commands of the lane join the
round-robin of the command register once the job's own segments are issued, with their
``spill`` and ``spill_seq`` fields, and count as issued commands (the outstanding count is 4
bits wide); while the lane drains (kill or poison) they are taken and dropped. A job with
``to_cts`` 0 behaves as before.
