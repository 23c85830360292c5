Unified hash core (hce_core)
============================

One unified SHA-2 / Keccak core per core cluster, in the eclk domain. It runs every FIPS 180-4
SHA-2 compression function (one 64-bit lane, or two SHA-224/256 lanes in lockstep) and
Keccak-f[1600] (FIPS 202) for SHA-3, SHAKE, cSHAKE and KMAC, on one shared state bank. The
organisation follows SHARMONY: Composing SHA-2 and SHA-3 Hardware for Crypto-Agile PQC,
TCHES 2026, section 3 (dual-lane execution, shared control and round counter) and section 4
(one register bank for both families, the constant ROM addressed by a mode base plus the round
counter, and the chaining update with two adders on a serial load path).

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_core``
     - top level: wiring, digest-copy mux, save-port read register
   * - ``hce_core_ctrl``
     - one-entry command queue, phase sequencer, round and chaining counters, ROM address,
       parity reporting
   * - ``hce_core_bank``
     - 25 x 64-bit state bank, next-value selection, lane parity, parity injection
   * - ``hce_core_hreg``
     - SHA-2 chaining value H0..H7 and the two chaining-update adders; the start value of a
       CORE_INIT (initial value or midstate)
   * - ``hce_core_mid``
     - midstate store: 25 x 64-bit words with two parity bits each (SHA-2 M0..M7 in words
       0..7, a Keccak midstate in words 0..24), its parity check per job lane and its
       injection
   * - ``hce_core_bbuf``
     - 21 x 64-bit block buffer written by the padding unit, and the chain patch from H or
       from Keccak state lanes 0..7 at a CORE_INIT (see Midstate)
   * - ``hce_sha2_round``
     - one SHA-2 round (carry-save trees, one carry-propagate adder per path)
   * - ``hce_sha2_sched``
     - message-schedule word and the registered h + K + W pre-add
   * - ``hce_keccak_round``
     - one Keccak-f[1600] round with the absorb XOR
   * - ``hce_core_rom``
     - constant ROM (SHA-256 K, SHA-512 K, Keccak RC) and the SHA-2 initial values
   * - ``hce_core_pkg``
     - core-private modes, lane map, ROM map and split-carry adder functions
   * - ``hce_keccak_round_masked``, ``hce_keccak_chi_masked``, ``hce_prng``,
       ``hce_core_mctl``
     - with MASKED_KECCAK = 1 only: the two-share round, one masked chi row with its register
       stage, the per-core PRNG and the masked round sequencing (see :doc:`masking`)

Interface
---------

As fixed in the unit interfaces; all payload types are from ``hce_pkg``.

.. list-table::
   :header-rows: 1

   * - Port group
     - Behaviour
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - ``hce_core_cmd_t``; one command is queued beyond the running one, so CORE_BLOCK
       commands run back to back. ``cmd_ready_o`` is high while the queue entry is empty or is
       being started in this cycle. A command starts from the queue entry, at the earliest in
       the cycle after it is accepted.
   * - ``bb_wr_valid_i``, ``bb_wr_i``
     - block-buffer writes, one per cycle, no ready: a word at index 0..20 under the 32-bit
       half mask (data bits 31:0 to the lower half, 63:32 to the upper), or a SHA-224/256
       schedule-word pair at index ``BB_PAIR_BASE`` + k (24..31, ``hce_core_pkg``): data bits
       31:0 to word 2k and bits 63:32 to word 2k+1, in the one half of the mask. A pair write
       leaves the buffer as two word writes would, so a single SHA-224/256 lane is written at
       64 bits per cycle. Indexes 21..23 are ignored.
   * - ``bb_taken_o``
     - pulse in the cycle a CORE_BLOCK captures the buffer; a write in that cycle already
       belongs to the next block.
   * - ``cmd_masked_i``, ``bb_wr_data1_i``, ``seed_*``, ``reseed_perms_i``, ``rnd_wait_o``,
       ``shr_inj_i``, ``shr_inj_fired_o``
     - masked Keccak (MASKED_KECCAK = 1, see :doc:`masking`): the job's masked flag read with
       its Keccak CORE_INIT, share 1 of each block-buffer write, the PRNG seed port
       (valid/ready, ``seed_req_o`` level, ``seed_rep_o`` pulse), the reseed interval, the
       N-cycle wait strobe and the share-bank parity injection. Without the option the inputs
       are unused and the outputs zero.
   * - ``bb_patch_i``
     - per lane, ``hce_bb_patch_t`` from the lane's chain sequencer: the block-buffer patch
       applied at the lane's next CORE_INIT while ``en`` is set (see Midstate)
   * - ``dig_valid_o``, ``dig_ready_i``, ``dig_words_o``
     - CORE_DIGEST copy: SHA-2 H0..H7 in words 0..7 (words 8..20 zero), Keccak lanes 0..20.
       Held stable until ``dig_ready_i``.
   * - ``st_rd_*``, ``st_wr_*``, ``st_chk_i``
     - save/restore while ``busy_o`` is low. SHA-2: index 0..7 is H0..H7 (a restore also
       writes the working variable, so the next block starts from it); Keccak: index 0..24.
       The port works in the mode of the last command; a restore follows the CORE_INIT of the
       job's algorithm. Read data one cycle after ``st_rd_en_i``. With ``st_rd_bb_i`` the read
       returns a block-buffer word (index 0..20) or, at index ``BB_PAIR_BASE`` + k, the
       SHA-224/256 schedule-word pair of half ``st_rd_half_i`` (word 2k in bits 31:0, word
       2k+1 in bits 63:32, the layout of the padding unit's pair write), so the cluster saves
       a partial block. ``st_chk_i`` (Keccak): parity check of lanes 0..20 (bit 0) and 21..24
       (bit 1) in that cycle, reported like any other read; a save read itself checks
       nothing, so one upset is reported once. ``st_wr_mid_i`` (with ``st_wr_en_i``, SHA-2 and
       Keccak): the word is also written into the midstate store (see Midstate).
   * - ``busy_o``
     - a command is running or queued, or a chaining update is in progress.
   * - ``abort_i``
     - per lane, a pulse: the lane's job has ended. From the abort until the lane's next
       CORE_INIT every SHA-2 block drops that lane's chaining update (H keeps its value; a
       block whose last round is already past keeps its update) and no parity error is
       reported for the lane, so a block of the ended job that is still queued or running can
       change neither H nor the lane's next job. An abort in the start cycle of the lane's
       CORE_INIT belongs to the job that the CORE_INIT starts. Keccak has no chaining update:
       the cluster clears and re-initializes the state of an aborted Keccak job.
   * - ``par_err_o``, ``par_grp_o``, ``par_lane_o``, ``par_multi_o``, ``par_inj_i``,
       ``par_inj_fired_o``
     - lane parity, see below; ``par_inj_fired_o`` pulses (registered) in the cycle after
       the write that stored an injected flip.
   * - ``mid_bad_o``, ``mid_multi_o``, ``mid_grp_o``, ``mid_word_o``, ``mid_inj_i``,
       ``mid_inj_fired_o``
     - midstate parity per job lane (registered levels) and its injection, see Midstate.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Cycles
     - Effect
   * - CORE_INIT
     - 1
     - lanes in ``lane_mask`` take ``alg``. SHA-2: H and a..h of those lanes take the initial
       value (32-bit values in the lane's half, 64-bit values in both halves), or with ``mid``
       the midstate words 0..7 of those halves; Keccak: all 25 lanes zero, or with ``mid`` the
       25 midstate words; rate taken from ``alg``. With ``mid`` the bank takes the stored
       parity bits of the midstate with the values (see Midstate).
   * - CORE_BLOCK
     - SHA-2 rounds + 4, Keccak 24
     - compress (SHA-2) or absorb and permute (Keccak) the block buffer.
   * - CORE_PERMUTE
     - 24
     - Keccak-f[1600] without absorb (XOF squeeze); a no-op in a SHA-2 mode.
   * - CORE_DIGEST
     - 2 or more
     - offers the digest copy until the squeeze unit takes it.
   * - CORE_CLEAR
     - 1
     - zeroes the halves in ``lane_mask`` of the state bank (with their parity), H, M, the
       h + K + W register and the block buffer (2'b11: all of it); a block-buffer write into
       those halves in the same cycle is lost, a write into the other half lands.

A SHA-2 CORE_INIT writes the working variables of its lanes' halves; the cluster starts a
lane-1 job only while lane 0 is idle or runs SHA-224/256, so no Keccak state is held in the bank
at that time.

The datapath mode of a command is derived, not configured: a command with lane 1 in its mask is
SHA-224/256 (lane 1 only ever runs that family); otherwise the algorithm of lane 0's last
CORE_INIT decides (SHA-224/256, 64-bit SHA-2 or Keccak).

State bank
----------

.. list-table::
   :header-rows: 1

   * - Lane
     - SHA-2
     - Keccak
   * - R0..R15
     - message-schedule window (R0 = W_t)
     - lanes 0..15
   * - R16..R23
     - working variables a..h
     - lanes 16..23
   * - R24
     - unused
     - lane 24

Each lane is two 32-bit halves with a write enable each; a SHA-224/256 lane pair uses the lower
half for lane 0 and the upper half for lane 1. The next value of each lane is selected from
mutually exclusive sources (CORE_CLEAR, CORE_INIT, block load, schedule shift, SHA-2 round,
chaining step, Keccak round, restore); a bound checker asserts that the window and the working
variables each take at most one source per cycle.

SHA-2 datapath
--------------

Per round cycle:

* ``hce_sha2_round``: T1 without h (Sigma1(e) + Ch(e, f, g) + hkw) in one carry-save level,
  shared by both paths; e = d + T1 (one more carry-save level, one carry-propagate adder);
  a = T1 + Sigma0(a) + Maj(a, b, c) (two more carry-save levels, one carry-propagate adder).
* ``hce_sha2_sched``: W_t+16 = sigma1(W_t+14) + W_t+9 + sigma0(W_t+1) + W_t (two carry-save
  levels, one carry-propagate adder) into R15 while the window shifts down; and the registered
  hkw = h + K + W of the next round (one carry-save level, one carry-propagate adder), so the
  round itself never adds h, K or W.

Every adder splits its carry at bit 32 in the SHA-224/256 mode: the carry-save carry vector
drops bit 32 and each carry-propagate adder is one 65-bit addition with a spacer bit at
position 32 (1 + 0 propagates the carry, 0 + 0 kills it). The 32-bit bit functions are applied
to both halves; the 32-bit SHA-256 constant is repeated in both halves. Both lanes share the
round counter and the constants.

Block timing (cycle 0 is the start cycle; R = 64 or 80):

.. list-table::
   :header-rows: 1

   * - Cycle
     - Activity
   * - 0
     - R0..R15 <- W0..W15 from the block buffer, ``bb_taken_o``; ROM addressed with K0
   * - 1
     - pre-add: hkw <- h + K0 + W0; window shift (W16)
   * - 2 .. R+1
     - rounds 0..R-1; each forms hkw of the next round
   * - R+2 .. R+5
     - chaining steps 0..3
   * - R+4
     - the next block's start cycle (its window load overlaps chaining step 2)
   * - R+5
     - the next block's pre-add (its h is taken from g, which chaining step 3 shifts into h)

Back-to-back blocks therefore take R + 4 cycles: 84 for the SHA-512 family, 68 for a
SHA-224/256 block pair (both lanes).

Two rounds per cycle (option)
-----------------------------

``SHA2_ROUNDS_PER_CYCLE`` (parameter of ``hce_top``, ``hce_eng_top``, ``hce_cluster`` and
``hce_core``; 1 or 2, checked at elaboration; default 1) selects one or two SHA-2 rounds per
round cycle. Configuration ``rtl/cfg/datacenter_rot_2r.f`` is Datacenter-RoT with the option;
REG_FEATURE bit FEAT_SHA2_2R (17) is set only in a build with the option. Keccak keeps one
round per cycle; the core's ports and handshakes are the same for both values.

Critical-path budget (eclk 2.5 ns, ASAP7 slow corner before placement; a 32-bit carry-propagate
add stage about 1.1 ns, the 65-bit spacer adder about 1.3 ns, an XOR3 about 0.1 ns, a
carry-save level about 0.12 ns, bank mux and flop about 0.25 ns):

* What is resolved before the cycle: both h + K + W words. Round t+1's h is round t's g, and
  with two rounds per cycle the pair (t, t+1) takes h from f and from e of the state two rounds
  earlier, so the schedule stage registers hkw0 = f + K_t + W_t and hkw1 = e + K_t+1 + W_t+1
  (h and g in a pre-add cycle whose a..h hold, g and f when a chaining step shifts them by one).
  Each is one carry-save level and one carry-propagate adder off the round path.
* Round t (first), ordered by arrival time: Ch(e, f, g) and Maj(a, b, c) (one gate level after
  the flops) enter the first carry-save level with hkw0 and d; Sigma1(e) and Sigma0(a) (two XOR
  levels) enter after it. e' = Ch + d + hkw0 + Sigma1 is two levels (one behind Sigma1) and one
  carry-propagate adder; a' = Ch + Maj + hkw0 + Sigma1 + Sigma0 is three levels (one behind
  Sigma0, two behind Sigma1) and one adder. The one-round datapath keeps its own order
  (Sigma1 first), unchanged. a' and e' must resolve here: Sigma0, Sigma1, Ch and Maj of round
  t+1 are bit functions of a' and e' and do not distribute over a carry-save pair.
* Across the round boundary: c + hkw1 is resolved by its own adder beside round t (c and hkw1
  are stored values), so round t+1's e'' = Sigma1(e') + Ch(e', e, f) + (c + hkw1) is one
  carry-save level and one adder; and hkw1 + Ch(e', e, f) + Maj(a', a, b) is reduced to a
  carry-save pair while Sigma1(e') and Sigma0(a') (one XOR level more than Ch and Maj) are
  still forming, so a'' takes the two Sigma words in two more levels (Sigma1, then Sigma0).
* Round t+1 (second): e'' and a'' each end in one carry-propagate adder (both resolve at the
  end of the cycle into the bank).
* Path: Sigma 0.1 + 2 levels 0.24 + adder 1.3 + Sigma 0.1 + 2 levels 0.24 + adder 1.3 + mux
  and flop 0.25 = about 3.5 ns. Two carry-propagate adders in series are the loop's minimum
  (the bit functions need binary a and e every round), so 400 MHz is not expected with the
  option; the measured period is in the README (``make synth-core SHA2_RPC=2``).
* Measured (``make synth-core SHA2_RPC=2``, the whole cluster, Yosys and ABC for ASAP7, OpenSTA
  slow corner, before placement), first attempt (the round order of the one-round datapath in
  both rounds): worst setup slack -542 ps at 2.5 ns, so the best period reached is 3.04 ns
  (329 MHz); 352,638 cells. Its worst path runs from e (bank lane 20) through both rounds into
  the parity bit of the written half: about 1.84 ns to the second adder's sum, then the 32-bit
  parity tree, which ABC mapped as a chain of about 12 XNOR gates (about 0.9 ns). Endpoints
  the option does not touch miss in the same run (the padding unit's ``pad_ctx_sess``, -465
  ps; the one-adder pre-add ``hkw``, -423 ps; ripple-like MAJ chains in the one-word schedule
  adder), so part of the miss is the mapping of the grown cluster, not the two rounds; a
  one-round baseline of ``make synth-core`` was not re-run here. Second attempt (the
  arrival-time order above): the cluster's worst slack -457 ps, now in the padding unit
  (``key_beat_i`` to ``pad_ctx_sess``, a path the option does not touch), so the best period
  reached for the cluster is 2.96 ns (338 MHz); 353,694 cells. The core's worst endpoint is
  still the parity of e after two rounds, at -270 ps (2.77 ns, 361 MHz for the core alone).
  At 2.96 ns a core hashes 7.9 bits per ns with SHA-512 (1024 bits in 44 cycles) and 9.6 bits
  per ns with dual-lane SHA-256 (two 512-bit blocks in 36 cycles). What would close the rest:
  a parity tree kept balanced after the second adder (or parity predicted from the adder's
  carries), and the padding unit's own paths. Third attempt (this release): the parity of a,
  b, e, f written by a round is a one-cycle pipeline (Lane parity, Parity pipeline), so the
  round adders end in the bank's next-value select and the flop, with no parity tree after
  them; the padding unit's key beat path has been registered since the second attempt.
  Measured (``make synth-core SHA2_RPC=2`` on the RTL before the block-buffer area cut, RAM
  wrappers as macros, 57 minutes on the shared machine): 197,585 cells (17,464 flops), two RAM
  macros, area 26,293 um2; the cluster's worst setup slack -12.1 ps (TNS -16.5 ps, three
  failing endpoints), so its best period is 2.512 ns (398 MHz). The failing endpoints are
  outside the core: the tree sequencer's leaf address register (``job_i`` through a ripple
  carry chain of the address add into ``u_cts.u_cts_tree.u_rd.leaf_addr_q``, -12.1 ps) and
  two bits of the padding unit's ``pad_ctx_sess`` (-4.0 and -0.4 ps). The core's worst
  endpoint is bank lane 16 (a) after two rounds, +14.9 ps, then lane 20 (e) +16.2 ps and a
  parity register +39.6 ps: with the parity pipeline the two-round datapath meets 400 MHz.
  Worst hold slack +45.1 ps. At 2.512 ns a core hashes 9.3 bits per ns with SHA-512 (1024
  bits in 44 cycles) and 11.3 bits per ns with dual-lane SHA-256 (two 512-bit blocks in 36
  cycles). 400 MHz for the whole cluster with the option stays a miss of 12.1 ps, in the tree
  sequencer's input path, which the option does not touch.
* Dual lane: every carry-save carry vector drops bit 32 and both adders of both rounds are the
  65-bit spacer adder, so the lanes never exchange a carry in either round.
* Schedule: the window shifts by two per round cycle (Ri <- Ri+2); R14 <- W_t+16 from R0, R1,
  R9, R14 and R15 <- W_t+17 from R1, R2, R10, R15. The two words are independent, two
  carry-save levels and one adder each, in parallel.
* Constants: the ROM is addressed with mode base plus 2 x round counter and returns the even
  entry and the odd entry beside it (address bit 0 forced to 1, no adder), both registered.
  Keccak still reads one RC per cycle at mode base plus round counter.
* Parity: the bank generates parity from every written half (R0..R15 on each shift by two, c,
  d, g, h from the shift by two) and stores the injected flip on the next write as before,
  except for a, b, e, f written by the two rounds: their parity is a one-cycle pipeline (see
  Lane parity, Parity pipeline), so no parity tree follows the second adder. The controller's check set needs no change: R0..R15 on every
  schedule step, a..g on every round cycle (which now also covers the hkw sources f and e), h
  and g in a pre-add whose a..h hold, a..h in a chaining step (which covers the pre-add's g and
  f when the two overlap).
* Chaining update: unchanged (four steps on the serial load path with its two adders). Blocks
  take 32 + 4 = 36 cycles (SHA-224/256 pair) and 40 + 4 = 44 cycles (SHA-512 family), inside
  the targets of 40 and 48, so the chaining update does not need to change.
* Round control: ``cnt_q`` counts round cycles (1..32 or 1..40); the last round cycle starts
  the chaining update as before. The ROM address, the round-cycle count, the last-round to
  chaining-step handshake and the mode hold are proved for both parameter values by
  ``dv/formal/hce_core_ctrl_r1.sby`` and ``hce_core_ctrl_r2.sby`` (``abc pdr``, unbounded) and
  checked in simulation by their twin ``hce_core_rctl_chk`` (bound into every controller).

Chaining update
---------------

H0..H3 and H4..H7 are two four-word rings. In chaining step k (k = 0..3) the a-side adder
forms H3 + d and the e-side adder H7 + h; the sums enter H0 and H4 while the rings rotate, and
enter the working variables a and e while b..d and f..h shift as in a round. The final a..h of
the block appear at d and h in the order d, c, b, a and h, g, f, e, so after four steps both H
and a..h hold the new chaining value and the next block needs no separate load. A half whose
lane is not in the block's lane mask, or whose lane was aborted, adds zero and keeps its H.

Keccak datapath
---------------

A CORE_BLOCK absorbs the rate lanes of the block buffer (rate taken from lane 0's algorithm)
and runs round 0 in its start cycle; rounds 1..23 follow, one per cycle, so blocks take 24
cycles back to back (XOF squeeze: CORE_PERMUTE then CORE_DIGEST, 26 cycles). The round is
theta, rho, pi, chi and iota in one combinational stage.

Constant ROM
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - 0 - 63
     - SHA-256 K (FIPS 180-4 section 4.2.2), 32-bit, zero-extended
   * - 64 - 143
     - SHA-512 K (FIPS 180-4 section 4.2.3)
   * - 144 - 167
     - Keccak-f[1600] RC (FIPS 202 section 3.2.5)

The address is the mode base (0, 64, 144) plus the round index of the next cycle; the output
is registered. While idle the ROM holds entry 0 of the current mode, so a Keccak round 0 can run
in a start cycle; when a Keccak block follows a SHA-2 command without a Keccak CORE_INIT in
between, the start waits one cycle for the mode switch. The SHA-2 initial values (FIPS 180-4
section 5.3, including the SHA-512/t values) are a separate combinational table in the same
module, since CORE_INIT loads all eight words in one cycle.

Midstate
--------

A chain step or tree node hashes ``prefix || T`` from the prefix's cached state. The core keeps
that state in the midstate store ``hce_core_mid`` beside the state bank: 25 words of 64 bits,
each in two 32-bit halves with their own write enables and one parity bit per half (50 parity
groups, as the bank's lanes). A SHA-2 midstate M0..M7 uses words 0..7 (the two SHA-224/256
lanes keep two midstates in the halves of those words); a Keccak midstate uses all 25 words.
One store serves both: a Keccak or 64-bit SHA-2 job holds the whole core, so no SHA-224/256
midstate of the other lane can be live beside it.

Writes. The store is written only by a restore write with ``st_wr_mid_i`` (the save/restore
engine sets it for a midstate restore, ``hce_ctx_lane_req_t.mid``, SHA-2 and Keccak alike),
which writes the bank (SHA-2: H and the working variable; Keccak: the lane) and the midstate
word in the same cycle, and by CORE_CLEAR of its halves (every word). Parity is generated from
the written value. The write also records what the store holds (SHA-224/256 halves, 64-bit
SHA-2 or Keccak) from the core's mode: the restore follows the pass's CORE_INIT, which set the
mode. A chaining update, a Keccak round, a CORE_INIT and a restore write without
``st_wr_mid_i`` leave the store alone.

Start of a pass. A CORE_INIT with ``mid`` loads, in one cycle, H and a..h of its halves from
words 0..7 (SHA-2: the start value is one 2:1 select of the store and the initial-value table,
on the same path as the table) or all 25 bank lanes from the 25 words (Keccak: the select sits
on the CORE_INIT input of the bank's next-value mux, not on the round path). The bank lanes
loaded from the store take the store's parity bits, not parity generated from the value: an
upset of a midstate word that happened after the cluster's check (below) is still a parity
mismatch in the bank and is reported on the first read of that lane by the step (Lane parity).
So the first pass of a chain or tree restores the midstate once and every later pass starts
from the store with CORE_INIT alone, for SHA-2 and Keccak.

Parity check. Every cycle the store compares the parity of each stored half with its parity
bit and reports per job lane, registered (``mid_bad_o``, ``mid_multi_o``, ``mid_grp_o``,
``mid_word_o``): for a SHA-224/256 store lane l owns half l of words 0..7; for a 64-bit SHA-2
store lane 0 owns both halves of words 0..7; for a Keccak store lane 0 owns both halves of all
25 words. ``mid_multi_o`` is two or more groups in error (both halves of a word, or two
words), ``mid_word_o`` the lowest word in error, ``mid_grp_o`` the halves in error. The report
is a level, valid one cycle after the last write; the cluster reads it before it starts a
pass from the store (cluster page, "Midstate check").

Injection. ``mid_inj_i`` (``hce_ecc_inj_t``, the engine copy of INJECT with ``RAM_MIDSTATE``
and the core field) flips stored data bits on the next write of word ``bit_a`` (0..24) after
arm rises: bit ``bit_b`` (0..63), and with ``dbl`` also bit ``bit_b ^ 32`` (the other half, so
both parity groups of the word fail). It fires once per arm; ``mid_inj_fired_o`` pulses in the
cycle after the write. A flip into a half that the write does not store (the other lane's half
of a SHA-224/256 write) is lost, and the injection still counts as fired. The parity stored
with the word is that of the value before the flip.

Block-buffer patch (direct chain feedback, every CHAIN algorithm). ``bb_patch_i``
(``hce_bb_patch_t``, one per lane, registered in the lane's chain sequencer) names, for a CHAIN
job after its first step, the message bytes that take a byte of the step output (``fb_be``, 168
bits, and ``fb_off``) and two counter windows (4-byte unit, byte enables and bytes). In the
start cycle of a CORE_INIT (with ``mid``, or without it when the cluster reloads the midstate
from the context store), for each lane in its mask whose ``bb_patch_i`` has ``en`` set,
``hce_core_bbuf`` writes message byte p of the lane's block: the step output's byte p - fb_off
where ``fb_be[p]`` is set, then the counter windows' bytes (window 1 last); every other byte
keeps its value. ``fb_be`` lies inside the feedback window: lane 0's set bits p satisfy
fb_off <= p < fb_off + 64, lane 1's (SHA-224/256) fb_off <= p < fb_off + 32 (the chain
sequencer sets bytes fb_off to fb_off + fb_len - 1, and the descriptor decode keeps fb_len
within the digest); ``hce_core_chk`` asserts it at every patch. The step output and the
placement depend on the CORE_INIT's algorithm:

* SHA-224/256: the lane's half of H0..H7, big-endian; message byte p is byte 3 - p mod 4 of
  half l of word p / 4 (each lane its own patch);
* SHA-384/512: H0..H7, big-endian; message byte p is byte 7 - p mod 8 of word p / 8 (lane 0's
  patch);
* Keccak: state lanes 0..7, byte j in bits 8 (j mod 8) of lane j / 8, the first 64 bytes of
  the squeeze; message byte p is byte p mod 8 of word p / 8 (lane 0's patch). Their parity is
  checked in that cycle (State-bank parity).

H and the state are the previous block's result: a CORE_INIT starts only with the chaining
update idle, and the patch reads them in the cycle the CORE_INIT overwrites them from M, the IV
or zero. A restore from the context store that follows the CORE_INIT (a midstate reload) writes
H and the state only after it. So the block buffer, which nothing else writes for the lane while
its job runs (the padding unit is idle for the lane; a 64-bit or Keccak job owns both halves),
holds the next step's block with its padding, and the next CORE_BLOCK loads it one cycle later.
The patch is one stage from flops (H, the state, the patch register) into the buffer's
byte-enabled flops, built so that no select spans the 168-byte buffer per lane and algorithm:

* Feedback by rotation: because the window is at most 64 bytes, message byte p takes byte
  p mod 64 of the 64-byte step output rotated by fb_off mod 64 (six 2:1 levels on 512 bits,
  after the 3-to-1 byte select of the output by mode); lane 1 takes byte p mod 32 of its
  32-byte digest rotated by fb_off mod 32 (five levels on 256 bits). A byte of the rotated
  output reaches its buffer bytes by wiring: in the 64-bit modes buffer byte b of word i reads
  rotated byte (8i + b) mod 64, for SHA-384/512 after one byte reversal per word of the rotated
  output (a 2:1 select on 512 bits); SHA-224/256 adds a 2:1 select on W0..W15.
* Counter windows by buffer half: a 4-byte counter unit is one buffer half in every mode
  (Keccak unit k is half k, SHA-384/512 half k xor 1, SHA-224/256 lane l's unit k half 2k + l;
  the bytes reversed in the SHA-2 modes), so a window's unit is decoded once per unit (one
  compare per unit and window) and each buffer byte picks from the four window halves
  (window 1 over window 0 over the feedback).

Message bytes past the longest template with its padding (55, 111 and 167) are never patched.
Measured with ``syn/synth_unit.sh hce_core_bbuf rtl/core/core.f eclk`` (Yosys for ASAP7 RVT,
slow corner, OpenSTA, before placement, every port delayed by 20 % of the period): the figures
of this form are in :doc:`cluster` (Area by submodule, Cuts). The form before it (a 1,344-bit
byte shift of lane 0's output by fb_off, a 512-bit shift for lane 1, per message byte and lane
the counter-window compares and selects, then a 3-to-1 placement select per buffer byte):
37,488 cells (1,344 flops), area 4,241 um2, worst setup slack +1,259 ps; the buffer without any
patch: 5,145 cells, 823 um2, +1,643 ps. A random comparison of the two forms (every mode, the
unused mode encoding, random feedback masks inside the window, counter windows anywhere,
writes and clears of the other half beside the patch) found no differing buffer word in
300,582 patches; it was run from the build folder and is not part of the test suite.
Run on the rotated form: ``make -C dv/unit/cluster`` with ``test_cluster_chain`` and
``test_cluster_mid_parity`` (76.3 eclk per paired SHA-256 step, as before) and ``make -C
dv/unit/cluster full`` (all six tests) pass; ``make -C dv/unit/core`` (14 tests) passes (its
bench ties ``bb_patch_i`` to zero, so it covers the buffer's write, clear and capture paths
only); at the top level on Datacenter-RoT test_chain, test_chain_perf, test_chain_perf_var,
test_chain_shake_perf, test_chain_faults and test_chain_faults_wide pass with the figures
unchanged (2,373 eclk; 2,372 / 2,372; SHA-512 5,658, 94.3 per step; SHAKE256 2,209; 1,055,
35.2 per step), and so do the same six on Secure-boot (test_chain_perf 9,147 eclk, INFO;
SHA-512 21,914; SHAKE256 7,249; 893, 29.8 per step). Not run on it: the other 19 tests of the
cluster's default set (stopped during its first test on the loaded machine), the
AXI_DATA_W=64 cluster build and the rest of the top-level default set.

``test_core_midstate`` (dv/unit/core, in the default set) restores prefixes of 0 to 3 blocks
for every SHA-2 algorithm and both SHA-224/256 lanes, then runs 3 to 5 passes of CORE_INIT with
``mid`` and the step's blocks (the padding counts the prefix) and compares every digest with
hashlib over ``prefix || message``; it checks that a restore write without ``st_wr_mid_i``, an
IV job in between and the chaining updates leave M alone, that two lanes in lockstep start from
their own midstates and that CORE_CLEAR of one half zeroes that half of M only; for SHA3-256 and
SHAKE256 it restores a Keccak midstate of one and two rate blocks and runs passes of CORE_INIT
with ``mid`` and one block, checked against hashlib. The midstate parity (check, injection,
parity carried into the bank) is tested at the top level (``test_midstate_parity``).

Lane parity
-----------

Each bank lane carries two parity bits, one per 32-bit half, generated from every written value
and compared with the stored data. A lane is checked in the cycles in which the running operation
consumes its value, so that one upset is counted once: the schedule window R0..R15 in every
pre-add and round cycle (each word is consumed as it shifts); a..g in a round (h already entered
hkw as g); the h source of a pre-add; a..h in a chaining step; all 25 lanes in a Keccak round;
lanes 0..20 when a Keccak digest copy transfers; lanes 0..7 in the start cycle of a Keccak
CORE_INIT that applies a chain patch (the step output it copies into the block buffer); the
lanes named by ``st_chk_i`` (the cluster's save check). Mismatches are mapped to job lanes: in
the SHA-224/256 mode the lower half belongs to lane 0 and the upper half to lane 1; otherwise
both halves belong to lane 0. Halves of lanes that are not running (never written since
reset) and lanes aborted since their last CORE_INIT are not reported. The report is
registered, one cycle after the read, per job lane:

* ``par_err_o[l]``: a pulse, a group of job lane l failed;
* ``par_grp_o[l]``: the 32-bit halves in error (bit 0 lower, bit 1 upper);
* ``par_lane_o[l]``: the lowest state-bank lane index (0..24) in error;
* ``par_multi_o[l]``: two or more parity groups failed (a group is one half of one bank lane:
  both halves of a lane, or halves of two lanes), which the cluster reports as uncorrectable.
  The count uses no adder: pairs inside each row of five bank lanes, then pairs of rows.

Injection: with ``par_inj_i.arm`` high, the next write of lane ``bit_a`` stores data bit
``bit_b`` (and ``bit_b ^ 32`` when ``dbl``) inverted while the parity is generated from the
correct value; the injection fires once per rising arm. Since every write regenerates the
parity, an upset is reported at the first read after it.

Each stored value is reported once. A lane that is held and read by two commands (a Keccak
digest copy or save check, then the next CORE_PERMUTE, whose round 0 starts one cycle after the
copy and two cycles before the job's kill reaches ``abort_i``) would otherwise report one upset
twice, which the cluster counts as two groups (ST_STATE_PARITY instead of ST_RETRY). The
controller therefore keeps one flag per half of every bank lane: set when a check of that half
finds a mismatch, cleared by any write of the half (``lane_we_o`` of the bank; a write in the
same cycle wins, the value stored is a new one). A flagged half's mismatch is masked. The
parity of every fresh value is still checked, and so is a held value that was clean when last
checked: a later upset of it is a new error and is reported. The flag is set whatever the
report mask says; a half is always written (CORE_INIT, block load, Keccak init or restore)
before a new job of its lane reads it. The mask is one AND gate on the report path, after the
parity tree. ``test_core_save_bb`` checks one report for a held lane read by two save checks and
a CORE_PERMUTE, and a new report after a rewrite; ``test_cluster_retry`` the retry status of a
digest-copy flip with more than one output block.
The H and M registers and the block buffer carry no parity.

Parity pipeline (two rounds per cycle)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``SHA2_ROUNDS_PER_CYCLE = 2`` the halves of a, b, e and f written by a round cycle (the
outputs of the second carry-propagate adders and the first round's a and e) take no parity in
the write cycle; the write cycle's parity tree would follow the second adder (about 0.9 ns). The
half is marked pending for one cycle, and its parity is taken from the stored value one cycle
later: if the half is not written again, its parity register takes the parity of the stored half
at the next edge; if the half moves (the shift by two of the next round cycle into c, d, g, h, or
a chaining step), the destination's parity is generated from the stored source value, as for
every shift. While a half is pending it has no parity to compare: its ``par_bad_o`` is its
injected flip only (below). Every operation that reads a, b, e or f in the cycle after a round
(the next round, or the first chaining step) checks it there, as in the one-round
configuration. The parity of a half written from
any other source (restore, CORE_INIT, clear, chaining step, Keccak round, schedule window) is
generated in the write cycle as in the one-round configuration, which is unchanged.

Window: an upset of a, b, e or f in the cycle after a round writes it (between the write edge and
the next edge) is taken into the parity generated from the stored value, so the lane parity no
longer sees it. The round cycle of that cycle has already read the flipped value, so the flip
goes into the hash. Nothing on main catches it: no other check covers a..h between rounds, so the
digest is wrong without an error (the same exposure as an upset in the round's combinational
logic, which the lane parity never covered). The window is one cycle per round-cycle write of
four of the 25 lanes; in the one-round configuration there is no window. Injection keeps its
meaning (the parity of the value before the flip): an injected flip of a pending half is
remembered (``par_flip_q``), is that half's mismatch in the pending cycle, and is undone in the
parity taken one cycle later if the half stays, so the injected error is reported at the same
read and with the same bank lane as in the one-round configuration (``make -C dv/unit/core
SHA2_RPC=2``, ``test_core_parity`` flips R17 and R20, both pipelined lanes; ``make -C
dv/unit/cluster SHA2_RPC=2``, ``test_cluster_parity`` checks the lane in the status detail).

Timing
------

eclk 2.5 ns at the ASAP7 slow corner. Per stage at most one 64-bit carry-propagate adder after
a carry-save tree: the a path is the longest SHA-2 path (Sigma0, three carry-save levels, one
65-bit adder, bank mux, parity generation); the Keccak round (absorb XOR, theta, rho, pi, chi,
iota, bank mux, parity generation) is one stage. The ROM output, hkw and the save-port read data
are registered; the digest copy is a single mux level into the squeeze unit's copy register.
Synthesis and timing results are in the Results section.

Differences from the reference design
-------------------------------------

* CORE_INIT loads all eight initial values in one cycle from a constant table instead of
  shifting them in over four cycles; the chaining update keeps the four-step serial path.
* The block buffer is absorbed into the Keccak state in the start cycle of the permutation
  instead of shifting r/64 words into the register chain, so a Keccak block takes 24 cycles
  whatever the rate.
* The two SHA-224/256 lanes may run different algorithms (SHA-224 and SHA-256) and different
  messages; a lane outside a block's lane mask keeps its chaining value.

Results
-------

Cycle counts, measured in simulation (Verilator) from back-to-back CORE_BLOCK commands:

.. list-table::
   :header-rows: 1

   * - Mode
     - Cycles per block
     - Target
   * - SHA-384/512, SHA-512/224, SHA-512/256
     - 84
     - 88
   * - SHA-224/256, both lanes
     - 68 per block pair
     - 72
   * - SHA-3, SHAKE, cSHAKE (any rate)
     - 24
     - 28
   * - XOF squeeze (CORE_PERMUTE + CORE_DIGEST)
     - 26
     - 28

Synthesis: the core and the squeeze unit are synthesized and timed inside one core cluster by
``make synth-core`` (figures and flow in :doc:`cluster`, section Synthesis and timing). In that
run, made before the cluster gained the chain and tree sequencers, the key use and the MAC passes
(eclk 2500 ps, ASAP7 RVT slow corner, before placement) the core's worst setup endpoint has +581
ps of slack: the state-bank next-value select into the parity bit of the new value (bank lane 15,
upper half); the squeeze unit's endpoints are not among the report's worst.

The core alone (``BUILD_DIR=... bash syn/synth_unit.sh hce_core rtl/core/core.f eclk``, eclk
2500 ps, ASAP7 RVT slow corner, before placement): with the midstate store 80,449 cells (5,500
flops), area 10,048 um2, WNS 0, worst setup slack +651.7 ps (``u_ctrl.phase_q`` to the h + K +
W register; the state-bank parity bits, now behind the midstate parity select, at +652.9 ps),
worst hold slack +28.8 ps. The same script on the core with the 512-bit midstate register M
and no parity (the design before the store): 67,554 cells (4,341 flops), 8,294 um2, worst
setup slack +666.0 ps (restore index to a bank parity bit). The store costs 12,895 cells,
1,159 flops and 1,754 um2 per core (+21 % of the core; four cores: 7,014 um2): 1,650 data and
parity flops with their enables replace M's 512, the check's 50 parity trees, the bank's
Keccak CORE_INIT select. The squeeze unit alone was not synthesized with this RTL.
