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

A tree runs on lane 0, and a SHA-224/256 tree of ``TREE_PAIR_LEAVES`` (8) leaves or more on
both lanes of its core (a *paired* tree): the stack controller keeps two independent nodes of
the tree in flight, one per lane, so the core runs their blocks together as one dual-lane
CORE_BLOCK. A smaller SHA-224/256 tree runs on lane 0 alone and leaves lane 1 to a
SHA-224/256 job; every other tree (SHA-384/512, SHA3, SHAKE) has the whole core, as before.
Section "Pairing" below gives the schedule, the lane join and the dispatcher rule.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_cts_tree``
     - top level: job registers, limit and stack cap, pass descriptors per lane, slot pool
       (free bitmap, lowest free slot first), the template RAM (32 x 64, ``hce_tech_ram_2p``)
       and its read-port share, the feedback path of both lanes, the message read-port share,
       error and idle, the sub-units and their wiring
   * - ``hce_cts_tree_ctl``
     - stack controller: stack map per depth (slot, height, first leaf, spill sequence,
       pending lane), depth, spilled and pushed counts, next-step decision (combine on a free
       lane, push, spill, fill, root), one pass offer register per lane, the core's spill
       count and each fill's sequence number
   * - ``hce_cts_tree_rd``
     - leaf and fill read scheduler: leaf address accumulator, slot reservation, command
       register, return order, routing of the lane's words (template, leaves, fills)
   * - ``hce_cts_tree_msg``
     - pass-message builder of one lane (two instances): template-word reads one word ahead,
       child reads, child aligner, merge of template, children, height and index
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

As fixed by the contract, widened to both lanes: ``ctrl_cts_start_i`` with
``ctrl_cts_pair_i`` (the job runs on both lanes), ``ctrl_cts_job_i`` (``hce_cts_job_t``),
``ctrl_cts_kill_i`` (lane 0's), ``tree_limit_i``; per lane the pass channel
``cts_ctrl_pass_*[l]`` (``hce_cts_pass_t``), ``cts_ctrl_join_o[l]`` (a pass of the lane is
due), the pass message ``cts_pad_*[l]`` and the feedback valid/ready ``fb_*[l]`` (one shared
``fb_word_i``, ``hce_out_word_t`` DATA words); ``cts_ctrl_done_o`` (bit 0: the one-leaf root
is sent; bit 1: lane 1 gets no further pass); lane 0's word stream ``seq_cts_*`` and read
commands ``cts_seq_cmd_*`` (``hce_cts_rd_t``); the output words ``cts_out_*`` (spill bursts
and the one-leaf root); ``cts_ctrl_err_o`` with ``cts_ctrl_err_status_o`` and
``cts_ctrl_err_detail_o``; ``cts_ctrl_idle_o``; the node-stack RAS points ``stack_inj_i``,
``stack_inj_fired_o``, ``stack_evt_o``, ``stack_scrub_i``, ``stack_scrub_valid_o``,
``stack_scrub_addr_o``. Signal-level rules of this unit:

* ``seq_cts_ready_o`` is always high: every word of the lane is taken (words of no job are
  dropped). ``fb_ready_o[l]`` is high outside lane ``l``'s feedback (words are dropped there)
  and follows the 2-word feedback FIFO during it; a word is offered to the FIFO only while it
  has room, so a killed lane's word dropped by the squeeze path leaves no offer behind.
* ``cts_ctrl_err_o`` is a one-cycle pulse, at most one per job, with status ``ST_STACK_ECC``
  and the RAM word address ``{slot, word}`` of the uncorrectable word as detail.
* ``cts_ctrl_done_o[0]`` pulses in the cycle the root's last DATA word of a one-leaf tree is
  taken; ``cts_ctrl_done_o[1]`` is high from the decision of a paired tree's root pass to
  the job's end.
* A kill drops ``cts_ctrl_pass_valid_o``, ``cts_pad_valid_o`` and ``cts_seq_cmd_valid_o`` in
  the cycle after it (the sequencer takes a command offered in the kill cycle and drains its
  data); an output burst that has been started is finished whole on ``cts_out``.

Stack evaluation
----------------

The controller decides one step per cycle over the stack map. With ``n`` leaves there are
``n - 1`` passes; the canonical stack has at most ``ceil(log2 n) + 1`` entries (13 at 4,096
leaves) and the stack cap below keeps every job within it; the map has 16 places.

* Stack map (flops, one place per stack depth): the entry's slot in the node-stack RAM, its
  height (a leaf 0), the first leaf it covers, once spilled the spill sequence number of its
  burst, and a pending flag with the lane of the pass that computes it. Depth, spilled
  entries and pushed leaves are counters; the entries below the spilled count are in the
  scratch buffer, the others on chip.
* Combine: the lowest depth ``i`` whose entries ``i`` and ``i + 1`` are both finished (not
  pending), of equal height ``h``, with bit ``h`` of the left entry's first leaf zero, and
  with the right entry on chip. Such a pair is a whole aligned subtree of ``2^(h+1)`` leaves,
  and every aligned subtree inside ``[0, n)`` is a node of the RFC 6962 tree whatever ``n``
  is (the largest power of two below ``n`` is a multiple of the subtree size), so combining it
  at any time keeps the left-balanced shape. Once every leaf is pushed and nothing is pending,
  and no such pair is left, the stack holds the binary decomposition of ``n`` and the fold
  combines the top two entries until one is left. Both give the contract's height (left
  height + 1) and index (left first leaf >> (left height + 1), a shift).
* A combine is decided in one step: the parent takes the left child's place at once, pending,
  with the left child's slot (its feedback goes there) and the chosen lane; the entries above
  the right child move down one place (a shift of the flop map); depth - 1. The right child's
  slot goes back to the pool after its last message read. The lane's last feedback word
  clears the pending flag of the entry tagged with that lane (found by the tag, since the
  entries move); the next decision sees it in the following cycle.
* Push: when no pair can combine and leaves are left, the next leaf is pushed, whether a lane
  is free or not, so the next pair is ready when a lane's feedback comes back; pushes stop at
  the stack cap, the largest stack of the one-lane evaluation of the job's leaf count (1 +
  the most ones in a leaf index below ``n``: 13 at 4,096 leaves), so a spilled entry's depth,
  and with it its scratch address, stays inside the caller's buffer of 64 bytes per entry of
  that evaluation. At the on-chip limit the oldest on-chip entry is spilled first, but only
  while no parent is pending: a pending parent's feedback may make a combine that frees room,
  and an entry spilled just before it would be combined would come straight back. A fill
  may hold one entry above the limit until its combine (a right child that was pending while
  leaves were pushed above it gets its spilled sibling back at the limit).
* Lanes: a pass goes to the lowest free lane (no pass offered, no feedback outstanding); lane
  1 only in a paired job. The root pass (every leaf pushed, depth 2) goes to lane 0, so the
  root's DATA words and the job's STATUS word leave through the same lane; lane 1 then gets
  ``cts_ctrl_done_o[1]`` (no pass left).
* Pass descriptor per lane: ``init`` = ``PASS_INIT_RESTORE`` for the lane's first pass (the
  core's midstate store keeps a SHA-224/256 midstate per half: each lane restores its own),
  ``PASS_INIT_MID`` otherwise, SHA-2 and Keccak alike (cluster page, Midstate check); ``last`` on the root pass; ``fb_bytes`` =
  node_len; ``msg_len`` = the template length. A lane's pass is offered once its previous
  message has left and its previous feedback is written.
* Slot pool: a free bitmap of ``STACK_ENTRIES`` bits, the lowest free slot taken first (a
  priority encoder over flops, no RAM search); a fill reservation wins over a leaf
  reservation in the same cycle. At most 13 live entries, 4 prefetched leaves and one fill
  are held at once, so 32 slots never run out.

Pairing
-------

Scheduling. In steady state both lanes hold a pass: leaf pairs and finished siblings are
combined on whichever lane comes free first, and pushes prepare the next pair meanwhile. The
two lanes' feedbacks come one after the other through the squeeze unit (lane 0's words, then
lane 1's), so lane 1's next pass starts a few cycles after lane 0's; the issue unit holds
lane 0's ready block for lane 1's (below) and the two blocks run as one CORE_BLOCK with both
lanes in its mask. Independent nodes of one height in different subtrees pair the same way,
as do a leaf pair and a higher node. Only the fold's last nodes (at most ``popcount(n) - 1``
of them, 0 for a power of two) and the highest levels of the tree, where fewer than two nodes
are ready, run on one lane.

Stack writes. The node-stack RAM keeps its one write port: the lane's read words first
(always granted), then feedback words. The squeeze unit sends one command's words at a time,
so one 2-word FIFO with the lane of each word takes both lanes' feedback; a write counter
walks each node's words and a per-lane slot register (the pass's left child) gives the
address. The FIFO's ready is the only stall of the feedback port; the core is never held.

Message builders. Each lane has its own ``hce_cts_tree_msg`` (child reads, child FIFO,
aligner, merge, output register). Both read the one template RAM (see Pass message) and share
the node-stack RAM's message read port, lane 0 first; the read
result returns to the lane that was granted (a lane tag through the two RAM stages). The
builder's child-FIFO credit covers its own reads only, so a lane that loses the port keeps
its request.

Lane join (cluster controller). A paired TREE is accepted on both lanes in one cycle (both
lanes idle; lane 0 is the owner, lane 1 the partner). The tree sequencer gets the pair flag
with the start (lane 1's start bit). The partner takes passes from its own channel and runs
them as lane 0 does (INIT, restore on its first pass, blocks, feedback DIGEST); it starts no
sequencer job and sends no STATUS word. An event of either lane (kill, abort, parity, the
tree's ST_STACK_ECC, which goes to lane 0) ends both lanes; the owner's STATUS carries the
owner's event, else the partner's. When lane 1 gets ``cts_ctrl_done_o[1]`` it clears its
half (CORE_CLEAR) and goes idle. ``cts_ctrl_join_o[l]`` tells the lane control that lane
``l``'s next pass is due (offered, feedback expected or being written, or in the decision
cycle after it); a TREE lane waiting for a pass counts as joining only then, so the other
lane's ready block waits for it only while a pass is coming, and goes alone once the tree has
nothing for that lane (the fold, a small tree's top levels).

Dispatcher rule. A SHA-224/256 TREE job of fewer than ``TREE_PAIR_LEAVES`` leaves is of the
pairing class and runs on lane 0: it may start beside a SHA-224/256 job on lane 1, and lane 1
beside it is a pair target for such jobs. A larger one, and every other TREE job, takes lane 0
of an idle core (a whole core). TREE targets are lane 0 only, so a tree never sits beside
another tree (the core has one node stack and one tree sequencer in the shipped
configurations): a second TREE job waits for a core. With ``TREE_JOBS`` = 2 see "Two jobs on
one core" below.

Two jobs on one core (``TREE_JOBS`` = 2)
----------------------------------------

With ``TREE_JOBS`` = 1 (both shipped configurations) the core has one tree context and the
rules above hold: a second TREE job waits for a core. With ``TREE_JOBS`` = 2 the tree sequencer
of a core holds two tree contexts, so a TREE job on one lane no longer owns the whole core: the
other lane may take a SHA-224/256 job or another TREE job. What is built and what is not is at
the end of this section.

Structure (``hce_cts_tree_dual``). Two ``hce_cts_tree`` instances, context 0 and context 1,
each with its own stack controller (stack map, depth, spilled and pushed counts, level map,
leaf counter, pass offer registers, status), read scheduler (leaf address accumulator, slot
reservation, return order), template RAM (32 x 64: each job's template and its offsets are
its own), slot pool, job registers (template length, offsets, node length, leaf count, scratch
address, limit, stack cap), error flag and output-burst unit. The node stack is one storage of
``STACK_ENTRIES`` entries split in two banks by the context bit, the top bit of the word address
``{context, slot, word}``: bank ``c`` is context ``c``'s ``hce_cts_tree_stack`` of
``STACK_ENTRIES / 2`` entries (two ``hce_ecc_ram_2p`` of 256 x 72 at 64 entries, the same bits
as one 512-word RAM). Each bank has its own write port (its lane's read words, its feedback),
read port and scrubber, so the two jobs never wait for each other at the RAM and no loop
searches it: the context bit selects the bank, the slot pool of a context covers its own bank
only.

Lane binding. Context 0 is bound to lane 0 and, for a paired tree, lane 1 as well; context 1
is bound to lane 1 only and is never paired (it is built with one message builder). Context 1
takes lane 1's start and kill, reads through lane 1's sequencer (its word stream and command
port), offers its passes on lane 1's pass channel, builds their messages on lane 1's message
port, and takes lane 1's feedback; its root pass runs on lane 1 and its STATUS word leaves on
lane 1. Context 0 is wired as today. The two lanes' passes meet only in the core, as two
SHA-224/256 lanes of one CORE_BLOCK (the issue unit's join rule: a lane waits for its partner
only while that partner's next pass is due, ``cts_ctrl_join_o``), so the two trees pair block
by block whenever both have a pass ready.

Each job keeps its own:

* on-chip limit: the smallest non-zero of the descriptor's stack_limit, ``tree_limit_i`` and
  the bank's ``STACK_ENTRIES / 2`` entries, and at least 2. At 64 entries a bank of 32 always
  holds a job (at most 13 live entries, 4 prefetched leaves and one fill), so no job needs more
  than half: a limit of 33 or more behaves as the stack cap, exactly as on the whole stack. A
  configuration below 64 entries can not build ``TREE_JOBS`` = 2 (checked at elaboration).
* spill area: its own descriptor's scratch buffer, spill bursts with its own job id;
* spill, fill and the spill sequence: the two contexts' bursts share ``cts_out`` and the core's
  spill sequence. One burst runs at a time on ``cts_out``: a context starts a burst only while
  neither output unit is busy, and context 1 not in a cycle where context 0 starts one
  (context 0 first); both contexts count every spill burst started on the core (their own and
  the other's), so a burst's number is its place in the core's sequence, and bursts reach the
  write DMA in number order, as its BRESP count needs;
* STACK_ECC: an uncorrectable word read for a pass, burst or root of context ``c`` ends that
  job only (its ``cts_ctrl_err_o``; detail the full word address with the context bit, so 256
  or more for bank 1); the other context runs on. A RAM_NODE_STACK injection goes to the
  first bank that has a user write: bank 0 if both write in one cycle (one flip per arm).
  The read events of the two banks merge into the core's one ``stack_evt_o`` without loss:
  bank 0's in its cycle; bank 1's in its cycle when neither a bank-0 event nor an older bank-1
  event is there, else into a 4-entry queue that leaves, oldest first, in cycles without a
  bank-0 event. While that queue (or the scrub reports' one, which merge the same way) holds
  an entry, bank 1 gets no read grant (``stack_rd_hold_i`` of context 1: message, output-burst
  and scrub reads wait). A read's event comes 2 cycles after its grant and a scrub report at
  most one held find and two reads in flight later, so at most 4 bank-1 reports are ever
  waiting (the dual checker asserts that the queues never refuse one). Bank 1 waits only after
  an ECC event, so the figures of clean runs are unchanged;
* kill, abort and completion: lane ``l``'s kill reaches only the context bound to lane ``l``
  (context 0 for a paired tree gets lane 0's); a queue abort is a kill of the lanes of its
  jobs; each context's done, idle and error belong to its lane.

A paired tree gives lane 1 up (lane release). While context 0 runs a paired tree and a
SHA-224/256 job (TREE or not) waits for lane 1, ``ctrl_cts_release_i`` asks context 0 to stop
using lane 1: it offers lane 1 no further pass (a pass already offered is taken and run), and
once lane 1's last pass has its parent written it raises ``cts_ctrl_done_o[1]`` as for the
root; lane 1 then clears its half and goes idle (cluster page, Paired tree), and the tree goes
on on lane 0 alone. A released tree stays unpaired to its end.

Dispatcher and cluster rule (``TREE_JOBS`` = 2, dispatcher page, TREE jobs; cluster page, Lane
rules). A SHA-224/256 TREE of fewer than ``TREE_PAIR_LEAVES`` leaves (of the pairing class)
takes either lane, as the other jobs of its class do: a pair target (a free lane whose
partner runs a SHA-224/256-class job, a small tree included) or a lane of an idle core. The
cluster decodes its lane from the job (``hce_cluster_dec``) and starts context 1 for a tree on
lane 1; lane 1's kill, error, idle and done are then context 1's (``hce_cluster_cts``, which
remembers whether lane 1's last TREE start was as a paired tree's partner). A SHA-224/256 TREE
of ``TREE_PAIR_LEAVES`` leaves or more takes an idle core, paired, as before; every other TREE
job (SHA-384/512, SHA3, SHAKE) needs the whole core, as the core runs those on one full-width
lane. The rule that lets a large SHA-224/256 tree that finds no idle core take lane 1 after the
lane release of a paired tree is not built (below).

What is built (``TREE_JOBS`` = 2 is off in both shipped configurations; ``hce_top``'s
``TREE_JOBS`` parameter, checked 1 or 2):

* ``hce_cts_tree_dual`` (the two contexts, the banks, the output-burst order, the shared spill
  sequence, the injection gate, the event merge) and the lane release in ``hce_cts_tree_ctl``,
  with the unit tests in ``dv/unit/cts_tree`` (``TB=dual``, ``test_tree_dual``);
* the cluster side (``hce_cluster_cts`` instantiates ``hce_cts_tree_dual`` when ``TREE_JOBS``
  is 2; ``hce_cluster_dec`` takes a small tree's lane from the job) and the dispatcher rule for
  small trees (``hce_disp_sel``), with the top-level test ``test_tree_dual`` (``make -C dv/top
  TREE_JOBS=2 CFG=secure_boot TESTCASE=test_tree_dual``; results in Tests below);
* not built: the lane release at the cluster and dispatcher (``ctrl_cts_release_i`` is tied
  low there): a second SHA-224/256 tree of ``TREE_PAIR_LEAVES`` leaves or more still waits for
  an idle core, so two 256-leaf trees do not share a core at the top level and the top-level
  figure of two such trees is not measured; the unit figure is below. Not measured either:
  synthesis and timing of the two-bank node stack (two 256 x 72 RAM macros in place of one
  512 x 72; the layout flow's macro list would change), which is one reason the option stays
  off in the shipped configurations.

Unit figure (``make -C dv/unit/cts_tree TB=dual``, ``test_tree_dual_perf``, INFO; the unit's
core model as in Throughput below, every stall off, read latency 20 to 40; the core model runs
the two contexts' passes side by side as it runs a paired tree's two lanes): two 256-leaf
SHA-256 trees (node_len 16, 54-byte template after a one-block prefix midstate) one after the
other on one lane each 89.6 eclk per node, one after the other paired 46.4, at once on one core
(one per lane, contexts 0 and 1) 45.1.

Leaf and fill reads
-------------------

The leaf reads are issued in leaf order as the contract says: one command of node_len bytes
per leaf at ``src_addr + j node_len``, the address kept in an accumulator (one adder). A leaf
read is issued only with a slot reserved for it and fewer than ``LEAF_AHEAD`` (4) leaves read
ahead of their push, so the words that come back are always taken and written into their slot
at once. The lane's words arrive in command order: first the template (the sequencer job's
own segment), written into the template RAM, then each command's words, routed by a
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

Template RAM. The job's template (up to 32 words) is written by the read scheduler into one
``hce_tech_ram_2p`` of 32 x 64 bits (the RAM wrapper; a register-file macro in a layout)
before any pass starts, and read by both lanes' builders through its one read port, lane 0
first. A builder asks for word 0 in its start cycle and for word ``w + 1`` in the cycle word
``w`` leaves, so a granted read arrives just when the merge needs it (one word per cycle, the
first in the cycle after the start as before); a builder that loses the port to the other
lane asks again while its word is missing and holds a word that arrives before its merge in a
64-bit register. Nothing reads a template word in the cycle it is written: a pass waits for the
whole template.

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
uncorrectable word on ``stack_scrub_valid_o`` / ``stack_scrub_addr_o`` by the scrub controller's
report rule (:doc:`common`): held while the entry is live, dropped when a message builder or the
spill path reads it (the job's STACK_ECC is the one record), reported when a push rewrites it or
a scrub read finds the entry free. ``stack_evt_o`` is the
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

Unit figures: ``make -C dv/unit/cts_tree`` (``test_tree_perf``, figures in ``tree_perf.txt``
of the build folder) with the unit's core model: 68 eclk per SHA-256 block plus 8 for the
digest and squeeze after a pass's last message word, the two lanes' passes run at once (the
model pairs perfectly), read latency 20 to 40, no stalls. These are figures at the tree
sequencer's ports with a modelled controller and core.

.. list-table::
   :header-rows: 1

   * - Tree (SHA-256)
     - lanes
     - eclk per node
     - core model per node
     - added by the tree sequencer
   * - 4,096 leaves, node_len 16, 54-byte template (one block per node)
     - one
     - 90.1
     - 76.0
     - 14.1
   * - the same
     - both
     - 44.1
     - 38.0
     - 6.1
   * - 1,024 leaves, node_len 32, 65-byte template (two blocks per node)
     - one
     - 162.0
     - 144.0
     - 18.0
   * - the same
     - both
     - 81.8
     - 72.0
     - 9.8

Top-level figures: ``make -C dv/top TESTCASE=test_tree_perf`` (Datacenter-RoT; engine-side
eclk from the TREE job's dispatch to its STATUS word, divided by the 4,095 nodes; the dual-lane
share from the CORE_BLOCK commands of the tree's core). The requirement's figures for the
two-block template are at most 90 eclk per node and at least 90 % of the blocks paired; the
test checks both. Before pairing the same tree took 160.5 eclk per node with 0 % paired.
Secure-boot (``CFG=secure_boot``, 1,024 leaves, INFO): 85.3 eclk per node, 99.1 % paired
(two-block); 49.4 and 99.1 % (one-block).

.. list-table::
   :header-rows: 1

   * - Tree (4,096 SHA-256 leaves, one-block prefix midstate)
     - eclk per node
     - blocks paired
   * - 32-byte nodes, 72-byte template (two blocks per node)
     - 84.7
     - 99.7 % (8,168 paired, 22 single)
   * - 16-byte nodes, 54-byte template of 22 address bytes and two 16-byte children (one
       block per node)
     - 49.1
     - 99.7 % (4,084 paired, 11 single)

The added cycles per node are the feedback words (2 at node_len 16) and their write, the stack
steps (a pass is offered 2 cycles after the feedback that makes it possible, pushes are done
while both lanes are busy), the 4 cycles from a pass taken to its first message word when the
children start in word 0, and the message words themselves; lane 1's pass starts a few cycles
after lane 0's (its feedback follows lane 0's through the squeeze unit), and the issue unit
holds lane 0's ready block for it. The single blocks are the top of the tree, where fewer than
two nodes are ready.

Checks
------

``dv/assert/hce_cts_tree_chk.sv``, bound into every ``hce_cts_tree`` by
``hce_cts_tree_bind.sv``: pass, message and command channels held with a stable payload until
taken or killed; output words held across a kill (``hce_hs_chk``); the word stream always
taken; command lengths 1..64 and message byte counts, per lane; the root pass on lane 0 only;
at most 13 live entries, the top entry never spilled, on-chip entries within the limit (one
more while a fill waits for its combine); a fill only with a spilled entry and only of
a burst already started (``spill_seq_ok`` against the core's count); reservations of free
slots only, one per cycle; burst and message starts only on an idle sub-unit; a job start only
when idle; no user read and write of one RAM word in a cycle; one error report per job.

``dv/assert/hce_cts_tree_dual_chk.sv``, bound into every ``hce_cts_tree_dual`` by
``hce_cts_tree_dual_bind.sv`` (each context keeps its own ``hce_cts_tree_chk``): lane 1 served
by one context at a time (no pass, message word or feedback expectation of both at once); a
context-1 start only with lane 1 not a running paired tree's partner; one context's output
word at a time and no two burst starts in one cycle; both contexts' spill sequence counts
equal; one injection per arm across the banks; no bank-1 event or scrub report refused by
its queue. Covers: both contexts running; a bank-1 event queued behind a bank-0 one; a bank-1
event queued while its queue already holds one (the case a one-entry hold register lost).

Tests
-----

``dv/unit/cts_tree`` (cocotb, Verilator, the checker bound, random initial state): Python
models of the lane's sequencer and read DMA (template first, commands in order, random
latency, gaps and command stalls, spill reads held until ``spill_seq_ok``), of the controller,
padding unit, core and squeeze of both lanes (pass descriptors and messages per lane with
random stalls, each lane's first pass a restore, the root on lane 0, no lane-1 pass on a job
that is not paired, hashlib over prefix and message, feedback after a latency, the two lanes'
feedback words one lane at a time over the shared word) and of the output mux and write DMA
(random
backpressure, spill bursts written to a scratch memory and counted after a random BRESP
delay). Each job is paired (``ctrl_cts_pair_i``) with probability 1/2 unless the test sets
it. Expected roots come from ``tree_model.py``, the contract's recursive definition written
independently of the stack evaluation.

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
       clean jobs after each, and with the scrub running; in a paired 8-leaf tree a two-bit
       flip in leaf 0 (read by lane 0's builder, detail exactly 0) and in leaf 2 (the
       sequencer held after leaf 1, read by lane 1's builder, detail exactly 16)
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
     - the four unit throughput figures above (one lane and paired)
   * - ``test_tree_seq`` (``TB=seq``)
     - ``hce_seq`` and ``hce_cts_tree`` together (``hce_cts_tree_tb_top``, lane 0 connected
       as in the cluster) with a read-DMA model: the template segment and the tree reads
       through the sequencer's command register (stream, job id, spill fields checked), no
       word to the padding unit; trees of 1 to 33 leaves with SHA-256, SHA-512, SHAKE256 and
       spill; bus and ECC poison in the template, a leaf read and a read after a spill,
       answered with a kill; kills at random points; both units idle after each

Two contexts (``TB=dual``: ``hce_cts_tree_dual`` through ``hce_cts_tree_dual_tb_top``, one copy
of the unit bench per context on one clock, the write DMA's BRESP count, the scratch memory and
the spill headers shared as in the core; the tests are in ``test_tree_dual``):

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_tree_dual_pairs``
     - 12 pairs of jobs at once, one per context: random leaf counts (1 to 300), SHA-256,
       SHA-512 and SHAKE256, random node lengths and templates; one job of each pair at a
       limit of 2 or 3 (spill bursts of both contexts in the core's one sequence)
   * - ``test_tree_dual_kill``
     - a kill of one job at a random pass while the other one completes (both ways round),
       then a pair right
   * - ``test_tree_dual_ecc``
     - a two-bit flip armed while only context 1 writes: context 1 ends with one
       ST_STACK_ECC whose word address is in bank 1 (256 or more), context 0's job beside it
       right, the flip fired once; a one-bit flip while both run, corrected
   * - ``test_tree_dual_evt_merge`` (``test_tree_dual_evt``)
     - pairs of SHA-256 trees on both contexts while the bench flips one bit of every word of
       both banks (backdoor, several times): every read of a flipped word the bench sees at
       the banks' RAM read ports gives exactly one ``corr`` event with its word address on
       the merged ``stack_evt_o`` (none lost, none extra), both roots right
   * - ``test_tree_dual_release``
     - three paired trees on context 0 released in their middle (end of lane 1 after its last
       parent, no lane-1 pass after), then a tree on context 1 on lane 1, both roots right
   * - ``test_tree_dual_perf``
     - the unit figure of "Two jobs on one core" (INFO)

Run: ``make -C dv/unit/cts_tree BUILD_DIR=<folder>`` (11 tests), ``make -C dv/unit/cts_tree
BUILD_DIR=<folder> TB=seq`` (1 test) and ``make -C dv/unit/cts_tree BUILD_DIR=<folder>
TB=dual`` (6 tests; ``make test-cts_tree.dual``); the first
two passing on the paired design (about 2 s and 40 ms of
simulation, most of it ``test_tree_perf``); in ``make test`` as the suites ``cts_tree.tree`` and
``cts_tree.seq``. The cluster instantiates the unit on lane 0 and, for a paired tree, on
lane 1's channels too (``hce_cluster``, ``u_cts_tree``).

Top-level tests of the tree (``dv/top``, default set, both configurations; all nine below
pass on Datacenter-RoT and Secure-boot on the paired design, ``make -C dv/top
TESTCASE="..." CFG=...``; with the two-context option in the RTL and ``TREE_JOBS`` = 1 all nine
were run again on Secure-boot and pass, Datacenter-RoT was not run again; with ``TREE_JOBS`` = 2
``test_tree_perf``, ``test_tree_stack_ecc`` and ``test_tree_pair_ecc`` pass on Secure-boot,
with the same tree figures, 85.3 and 49.4 eclk per node, 99.1 % paired):

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_tree``
     - TREE jobs on every queue: leaf counts 1..255, node lengths 16..64, three algorithms
   * - ``test_tree_spill``
     - limits from EREG_TREE_LIMIT and stack_limit, spill ordering, SLVERR on a spill write
       and read
   * - ``test_tree_stack_ecc``
     - node-stack injection: single corrected, double STACK_ECC with the exact word address
       (leaf 0's first word, 0) as detail
   * - ``test_cts_ctx_invalid``
     - CHAIN/TREE midstate CTX_INVALID cases
   * - ``test_tree_perf``
     - the two top-level figures above; the two-block one checked against the requirement
   * - ``test_tree_pair_random``
     - SHA-224/256 trees of random leaf counts from 1 to 4,096 (a few large, many small), SHA-256
       HASH jobs beside them; placement checked by the lane monitor
   * - ``test_tree_pair_spill``
     - paired trees at limit 2 (register) and 3 (descriptor): the bytes of every spill entry
       (a leaf or node of the job, zero after node_len), exactly one read per written entry
       (bursts = reads), at least the forced depths, reads after the BRESP
   * - ``test_tree_pair_ecc``
     - two-bit flip armed before a paired tree (detail exactly 0, HALT, restart) and in its
       middle (STACK_ECC, record, both lanes end, next paired tree right); one-bit in the middle
   * - ``test_tree_pair_kill``
     - queue abort in the middle of a paired tree: ABORTED, both lanes end, the queue
       restarts and a paired tree completes; another queue's jobs complete throughout

With two tree contexts per core (``make -C dv/top TREE_JOBS=2 CFG=secure_boot
TESTCASE=test_tree_dual``, not in the default set: it needs that build):

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_tree_dual``
     - two queues of small SHA-256 trees (1 to 7 leaves, one of each pair at limit 2) with
       SHA-256 HASH jobs: roots against the model, rounds seen with both trees on the one core
       at once (at least 2), every placement checked by the lane monitor; a queue abort of
       one tree while the other runs beside it (ABORTED or OK, the other OK, the queue
       restarted); a two-bit injection while both run: one STACK_ECC whose word address is in
       the half of the lane it ran on, the other tree right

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

Not measured: timing after placement and routing, the fast corner. The table is the one-lane
design before pairing.

Area of the paired design. The 32-word template buffer (2,048 flops) is now the template RAM
behind the RAM wrapper (``hce_tech_ram_2p``, 32 x 64, a register-file macro in a layout), and
it is one for both lanes: the second message builder adds its child FIFO, aligner, merge and
output register and a 64-bit word register, no template copy. The stack map stays in flops
(16 places of slot, height, first leaf, spill sequence, pending flag and lane, 512 flops): the
controller compares every adjacent pair of places in one cycle (the sibling search) and
shifts the places above a combine down, which a RAM cannot do; it is not duplicated per
lane. Added per lane: a pass offer register (slot pair, height, index), the feedback slot
and word counter; the feedback FIFO is shared. ``syn/synth_unit.sh`` was not run on the
paired design.

Sequencer changes
-----------------

``hce_seq`` serves the tree sequencer (the sequencer section of :doc:`cluster` describes the
unit): the job field ``to_cts`` (registered per lane at the start) sends the lane's words to
``seq_cts_*`` instead of the padding unit; ``cts_seq_cmd_*`` commands of the lane join the
round-robin of the command register once the job's own segments are issued, with their
``spill`` and ``spill_seq`` fields, and count as issued commands (the outstanding count is 4
bits wide); while the lane drains (kill or poison) they are taken and dropped. A job with
``to_cts`` 0 behaves as before.
