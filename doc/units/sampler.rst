Rejection sampler (hce_sampler)
===============================

One per core cluster, eclk domain, between the squeeze unit and the cluster's output mux. It
runs the output of SAMPLE jobs (see :doc:`../programming`, "SAMPLE jobs"): it takes the job's
SHAKE128 or SHAKE256 stream as 64-bit squeeze words, cuts it into candidates of g bits least
significant bit first, masks them to w bits, keeps those below q, applies the value map, stops
at N kept, and writes the kept values as 2- or 4-byte little-endian coefficients in OUT_DATA
words. For every other job it is idle and the squeeze words pass it by.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_sampler``
     - job registers, the input stage with the carry of g = 12 and 24, the compare row, the
       truncation at N and the compaction network, the kept count and ``full_o``
   * - ``hce_sampler_pack``
     - coefficient format, the slot register, output words and bursts

Interface
---------

.. list-table::
   :header-rows: 1

   * - Ports
     - Behaviour
   * - ``start_i``, ``job_id_i``, ``params_i``
     - the cluster accepts a SAMPLE job (one-cycle pulse): loads ``hce_sample_params_t`` (g,
       w as a mask, q, N, coefficient bytes, map) and the job id, empties every stage.
   * - ``end_i``
     - the job's STATUS word is loaded into the output register: the sampler goes inactive.
   * - ``kill_i``
     - the lane's kill (abort, poison, parity, restore failure), a level from the kill cycle
       to the next job: flushes every stage and masks ``out_valid_o`` in the same cycle.
   * - ``active_o``
     - a SAMPLE job is between ``start_i`` and ``end_i``: the cluster sends every squeeze
       word here and takes the sampler's words in the squeeze words' place.
   * - ``full_o``
     - N candidates are kept (registered): the controller issues no further PERMUTE or
       DIGEST.
   * - ``idle_o``
     - no word in any stage and no slot held: the job's STATUS word may follow.
   * - ``in_valid_i``, ``in_ready_o``, ``in_data_i``
     - squeeze words (8 XOF bytes, byte 0 in bits 7:0; every word of a SAMPLE job is whole,
       the rates 168 and 136 being multiples of 8). ``in_ready_o`` depends on the sampler's
       registers only; it is high while full, killed or inactive (the words are dropped).
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - ``hce_out_word_t`` OUT_DATA words of the job id: 8 bytes each except the job's last
       (2 to 8 bytes, even), ``burst_end`` on every eighth word of a burst and on the last.

Candidates per squeeze word
---------------------------

The stream is continuous across words and rate blocks. For g = 4, 8 and 16 a word holds whole
candidates. For g = 12 and 24, 192 bits (three words) hold 16 or 8 candidates, and a candidate
may start in one word and end in the next: the sampler keeps the previous word's bits 63:48 as
a carry and the word's position in the three-word period (a two-bit phase, reset at the job
start). The leftover bits are always the top bits of the previous word, so the candidates of a
word are fixed bit selects of ``{word, carry[15:0]}`` for each (g, phase):

.. list-table::
   :header-rows: 1

   * - g
     - phase
     - carried bits in
     - candidates
     - bits left over
   * - 4 / 8 / 16
     - -
     - 0
     - 16 / 8 / 4
     - 0
   * - 12
     - 0, 1, 2
     - 0, 4, 8
     - 5, 5, 6
     - 4, 8, 0
   * - 24
     - 0, 1, 2
     - 0, 16, 8
     - 2, 3, 3
     - 16, 8, 0

A SHAKE128 block (21 words, seven periods) ends a period; a SHAKE256 block (17 words) does
not, and the carry and phase simply run on into the next block.

Pipeline
--------

Three registered stages, one word per cycle, each with its valid and an advance enable
(``stage k`` moves when stage k+1 is empty or moves):

1. Input register: the word, the carry (previous word's bits 63:48) and the cut (a 9-way code
   of g and phase). The carry and phase update at the input transfer.
2. Compare row: 16 candidate selects (each a 9-way select of fixed bit ranges by the cut), the
   mask, and 16 parallel 25-bit compares ``z < q``; the value map is a 16-entry constant table
   on the 4-bit candidate (eta 2: 2, 1, 0, -1, -2 repeated; eta 4: 4 - z). The kept flags and
   the (mapped) values are registered.
3. Truncation and compaction: the kept flags' exclusive prefix counts (four 4-flag counts and
   their prefix, then at most three flags inside a group), the remaining count
   ``rem = N - kept so far`` (a register), truncation of the flags whose prefix count is not
   below ``rem``, and the compaction network. The word's kept count is
   ``min(popcount, rem)``; ``rem`` and ``full_o`` (rem = 0) update as the word moves on.
   The compacted group (values 0..count-1, zero above) and its count are registered; a word
   that keeps nothing makes no group.

Compaction network: kept candidate k moves down by s(k), the number of rejected candidates
before it. Four levels of two-way selects move a candidate by 1, 2, 4 and 8 positions when
the matching bit of s(k) is set, least significant bit first. Two kept candidates i < j have
``s(j) - s(i) < j - i``, and after any number of low levels their positions still differ, so
each position takes at most one candidate per level and the network needs no arbitration.

Output packing (``hce_sampler_pack``)
--------------------------------------

Each coefficient is one 16-bit slot (2 bytes) or two (4 bytes, low half first); a mapped value
is sign-extended from 4 bits. A group of k coefficients is 1 to 32 slots. The slot register
holds SLOTS = 64 slots and a fill count: a group is appended behind the held slots (the group
shifted up by the fill, in slot steps, and selected per slot above the fill) when
``fill + slots <= 64``, a compare of registers only. An output word is slots 0..3; when it
transfers the register moves down four slots in the same cycle as an append.

Bursts: a burst of BURST_WORDS = 8 words (64 bytes, four beats of the 128-bit AXI port)
starts only when its eight words are held (fill >= 32), or, at the end of the job, once all N
coefficients are in; so a burst never waits for input, the output arbiter is never locked on
a waiting cluster, and the write DMA gets a whole burst. ``burst_end`` marks the eighth word
and the job's last word. Deadlock freedom: a group that does not fit leaves
``fill > 64 - 32 = 32`` slots, a whole burst, so the output can always move; the parameter
check at elaboration is ``SLOTS >= 4 BURST_WORDS + 32 - 1``. With 4-word bursts and 48 slots
(2,137 cells fewer) the unit bench and ``test_sample_perf`` measured the same rates and matrix
figures (1,152 and 5,872 aclk against 1,168 and 5,904); the 8-word bursts are kept for
64-byte write bursts (half the AXI write transactions of 32-byte ones).

Stop condition: N coefficients are kept at stage 3 (``full_o``), and the packer's last word
leaves once all N are in (``word_last``: all in and at most four slots held; its byte count is
twice the slots). Words that arrive after ``full_o`` (the chunks the controller had already
issued) are taken and dropped at the input.

Throughput
----------

The input takes one word per cycle whenever the packer takes the group ahead of it. Each
output word carries 8 bytes, so a word's kept bytes above 8 accumulate in the slot register
and drain at one word per cycle. At the core's XOF rate (one SHAKE128 block of 21 words per
at least 26 cycles, PERMUTE and DIGEST) the average kept bytes per cycle are
21 x 5.33 x 0.81 x 2 / 28 = 6.5 for ML-KEM SampleNTT and 21 x 2.67 x 0.999 x 4 / 28 = 8.0 for
ML-DSA RejNTTPoly with 4-byte coefficients, the output path's full rate. The unit bench
(``test_sampler_throughput``, input at one block per 28 cycles, output always ready) measures
no refused input word for either, at N = 256 and 1,024. Small groups with 4-byte coefficients
(g = 4 or 8 and a large q: up to 16 coefficients, 64 bytes per word) are output-bound: the
input then waits for the packer, which back-pressures the squeeze unit's output register, the
squeeze unit's copy and, through the digest handshake, the core (no word is lost).

Measured at the top level (``make -C dv/top perf``, ``test_sample_perf``; 20-cycle memory, no
backpressure; eclk between the first and last CORE_DIGEST handshake of the job's core per
block):

.. list-table::
   :header-rows: 1

   * - Figure
     - Datacenter-RoT
     - Secure-boot (INFO)
   * - SHAKE128 block while sampling, ML-KEM SampleNTT, N = 1,024, 2-byte (target <= 28)
     - 26.00 eclk, PASS
     - 30.58 eclk
   * - SHAKE128 block while sampling, ML-DSA RejNTTPoly, N = 1,024, 4-byte (target <= 28)
     - 27.47 eclk, PASS
     - 39.89 eclk
   * - ML-KEM-768 matrix A (9 SampleNTT polynomials, every queue), INFO
     - 1,168 aclk, 935 eclk; 329.1 eclk per polynomial per core (4 cores)
     - 2,192 aclk, 1,753 eclk; 183.8 eclk per polynomial (1 core)
   * - ML-DSA-65 matrix A (30 RejNTTPoly polynomials, every queue), INFO
     - 5,904 aclk, 4,723 eclk; 594.0 eclk per polynomial per core (4 cores)
     - 10,208 aclk, 8,167 eclk; 266.2 eclk per polynomial (1 core)

Per core, the XOF rate holds while sampling (26 eclk is the core's PERMUTE and DIGEST period).
Across four cores the matrix runs look bound by the shared output path (one 64-bit word per
aclk into the write DMA: 30 KiB of ML-DSA coefficients need at least 3,840 aclk of the 5,904
measured): a polynomial's run from dispatch to STATUS is 266 eclk on the single Secure-boot
core and 594 eclk on each of four Datacenter-RoT cores. This is read from the figures; no
breakdown of the output path's occupancy was measured. On Secure-boot the write path (64-bit AXI, two outstanding writes) takes the
coefficients more slowly than one core makes them, the output back-pressures the sampler and,
through it, the squeeze unit; the figure is INFO there (the target is specified at
Datacenter-RoT).

Timing (eclk 2.5 ns)
--------------------

Every stage starts and ends at registers. Stage 2 holds one compare row: a 9-way select, the
AND mask and a 25-bit magnitude compare per candidate, in parallel. Stage 3 holds the prefix
counts (3-bit adds of four flags, two 5-bit adds of their prefix, then at most three 1-bit
adds), an 11-bit compare per flag against ``rem`` and the four select levels of the
compaction network; the 11-bit ``rem`` update is one subtract. The packer's append is a 64-slot
barrel shift (six levels) and a per-slot select, then a four-slot shift selected by
``out_ready_i``, which reaches only that last select level. ``in_ready_o`` comes from the
stages' valid bits and the packer's fit compare; it does not depend on ``out_ready_i``, so no
combinational path runs from the output arbiter through the sampler into the squeeze unit.
Synthesis, ``BUILD_DIR=build/syn/hce_sampler bash syn/synth_unit.sh hce_sampler
rtl/core/core.f,rtl/cluster/cluster.f eclk`` (the project's unit flow: Yosys with the slang
frontend, ABC at the clock period, OpenSTA at the ASAP7 RVT slow corner before placement,
500 ps on every input and output):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 20,717 (1,975 flops), area 2,528 um2
   * - setup
     - WNS 0 ps, TNS 0 ps; worst slack +1,248 ps (``coef4_q`` to ``in_ready_o``: the fit
       compare of the packer into the output port, inside its 500 ps output budget)
   * - worst endpoints
     - all output ports (``in_ready_o``, ``out_o``); every register endpoint has more slack
       than the listed ones (with 4-word bursts and 48 slots: 18,580 cells, worst register
       endpoint ``u_pack.all_in_q`` +1,354 ps)
   * - hold
     - worst slack +37.3 ps

Not measured: timing after placement and routing, the fast corner, the sampler inside a
synthesized cluster (``make synth-core`` was not run with it).

Kill, abort and retry
---------------------

``kill_i`` follows the lane's kill term (``lane_kill`` of the controller: the kill event and
the kill state). In its first cycle the sampler masks ``out_valid_o`` and empties the stages
and the slot register; from then on every squeeze word is taken and dropped. So the words of
a killed SAMPLE job that reach the output register are those loaded before the kill cycle: the
cluster's kill rule (at most two DATA words after ``abort_i``) holds unchanged, and they are a
prefix of the job's output. A parity retry starts the job again with ``start_i``.

Checks
------

``dv/assert/hce_sampler_chk.sv`` (bound into every ``hce_sampler``): a stalled output word is
held (valid and payload) unless killed; a started burst offers its next word in every cycle
up to its ``burst_end``; output words of 2 to 8 bytes, even, OUT_DATA; the input is always
taken once full or killed. Cover points: candidates kept per word, 0 to the maximum of each g
(17 + 9 + 7 + 5 + 4 = 42 points, ``c_kept``). Verilator 5.052 folds the generated cover
properties into one coverage point (``coverage.dat`` of the unit bench: 12,320 hits in all),
so the per-count bins are decided by the bench's own bins, sampled on the same stage signals
(``test_sampler_cover_kept_counts`` fails on an empty bin).

Verification
------------

``make -C dv/unit/sampler`` (in ``UNIT_TESTS`` as ``sampler``): hce_sampler alone with its
checker, random initial register state, expected bytes from ``dv/model/hce_sample_model.py``
(the SAMPLE function written from the programming page) and, for the standards' sets, from
SampleNTT (FIPS 203) and RejNTTPoly and RejBoundedPoly (FIPS 204) as the standards write
them, on hashlib's SHAKE:

* ``test_sampler_standards``: random seeds, the four standard sets, random input gaps and
  output stalls;
* ``test_sampler_edges``: every g with w = 1, w = g and a random w, q = 2^w, a random q and
  q = 1 (for w <= 8), N exactly the candidates of one rate block (the N-th coefficient is the
  block's last candidate), N one less (mid-word), small and large N, N = 1 and N = 1,024;
* ``test_sampler_backpressure``: 30 random jobs with output stalls up to 90 %;
* ``test_sampler_kill``: kills at random cycles (no word offered in or after the kill cycle,
  the output before it a prefix, the next job clean);
* ``test_sampler_throughput``: the figures above;
* ``test_sampler_cover_kept_counts``: every kept-per-word count 0 to the maximum for every g
  seen at the compare row (the bench's own bins; directed jobs with q = 2^(w-1) for bins the
  earlier tests left empty).

All six pass. The cluster and top-level tests are listed on :doc:`cluster` and in
:doc:`../testplan`.
