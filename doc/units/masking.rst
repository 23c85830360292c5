Masked Keccak (build option MASKED_KECCAK)
==========================================

A first-order masked Keccak-f[1600] datapath for the Keccak family (SHA-3, SHAKE, cSHAKE,
KMAC, KMACXOF, their sessions, CHAIN and TREE), chosen per job by the descriptor flag
``masked``. MASKED_KECCAK (0 or 1) is a parameter of ``hce_core`` and ``hce_top``; with 0 (both
shipped configurations) none of the logic below exists and the core is the one of
:doc:`core`. The configuration ``rtl/cfg/datacenter_rot_masked.f`` is Datacenter-RoT with the
option.

Status of this release: the core part (share bank, masked round, PRNG, masked sequencing,
block-buffer shares, the squeeze unit's join of output words) is built and tested at the core
bench (``make -C dv/unit/core MASKED=1``, ``perf-masked``, ``leak``, ``leak-mutants``). The
cluster gives lane 0's masked flag to the core command, takes seed words for its core's PRNG
and ends a masked job ENTROPY_TIMEOUT (``make -C dv/unit/cluster MASKED=1``). The top level
has the entropy port and its crossing, the round-robin seed distribution, the engine registers
and ERR_CAUSE_ENTROPY; with MASKED_KECCAK, REG_FEATURE bit 18 (FEAT_MASKED) is set and the
descriptor flag is legal on one-shot Keccak-family HASH and KMAC jobs (``test_masked`` in
``datacenter_rot_masked``). The key store's MASKED_ONLY policy bit and its key shares (two
SECDED shares per slot, the sideband port's second share ``key_data1_i``, the CSR load split with
the key store's PRNG, zeroization and scrubbing of both shares, REG_INJECT bit 7 SHARE1) are
built (:doc:`key`, Key shares; ``make -C dv/unit/key MASKED=1``), and the padding unit writes a
masked KMAC job's key shares into the two block-buffer shares (:doc:`padding`, Key shares;
``make -C dv/unit/cluster MASKED=1``): no unit combines the shares of a masked job's key.
Masked sessions, masked CHAIN and TREE and the share-bank error-log id and injection are
specified below and not built (Not built in this release); the flag gives DESC_INVALID on
session parts, CHAIN and TREE.

Sharing
-------

Every Keccak state lane ``A[i]`` of a masked job is held as two shares, ``A[i] = S0[i] xor
S1[i]``. Share 0 is the core's state bank (``u_bank``, the one SHA-2 uses); share 1 is a second
instance of ``hce_core_bank`` (``u_bank1``) with the same lane parity, written only by the
masked round, CORE_INIT (zero), CORE_CLEAR and restore (zero: a restore writes the state into
share 0). SHA-2 and unmasked Keccak use share 0 only, with their timing unchanged.

The block buffer has a second share too (``u_bbuf1``, a second ``hce_core_bbuf``): the padding
unit writes block word ``i`` as the pair (``bb_wr_i.data``, ``bb_wr_data1_i``) under the same
index and half mask; the word absorbed is their XOR, and the core never forms it: share 0 of
the word goes into state share 0, share 1 into state share 1. Public words are written with
share 1 zero; key words with the key store's two shares.

Masked round
------------

A round is two eclk cycles, with a register stage between them.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work (each share alone unless stated)
   * - L (permutation start)
     - ``S_s <- pi(rho(theta(S_s xor B_s xor M)))`` for s = 0, 1: absorb of block-buffer share
       ``B_s`` (CORE_BLOCK; none for CORE_PERMUTE) and a refresh with 1,600 fresh bits ``M``
       added to both shares
   * - N (round r)
     - chi stage 1 per row bit (``a = S[x]``, ``b = S[x+1]``, ``c = S[x+2]``, ``z`` fresh):
       ``t0 = a0 xor (not b0 and c0)``, ``t1 = a1 xor (b1 and c1)``, ``u0 = (not b0 and c1)
       xor z``, ``u1 = (b1 and c0) xor z``, all four into the DOM register of the row
   * - C (round r)
     - compress ``q_s = t_s xor u_s``, iota on share 0 (``q0[0] xor RC_r``); rounds 0..22 then
       apply theta, rho and pi of round r + 1 in the same cycle (``S_s <- pi(rho(theta(q_s)))``);
       round 23 writes ``S_s <- q_s`` (the state at rest, as the save port and the digest copy
       expect)

The cross-domain products ``not b0 and c1`` and ``b1 and c0`` combine one share of one bit with
the other share of another bit; each is XORed with its fresh bit and registered before it meets
a same-domain term, so a glitch cannot carry both shares of a bit into one gate (domain-oriented
masking, Gross, Mangard and Korak, "Domain-Oriented Masking: Compact Masked Hardware
Implementations with Arbitrary Protection Order", 2016, section 4). The chi inputs come from
registers (the share banks hold the output of pi), so the glitch cone of a cross-domain product
holds one share of ``b`` and the other share of ``c`` only; merging compress with the next
round's linear layer keeps every cone inside one share. A one-cycle round would put the
compression of round r and the cross-domain products of round r + 1 in one cone (both shares of
a bit), which is why two cycles is the minimum for this structure. ``hce_keccak_chi_masked`` is
one row (5 bits, two shares, its DOM register); ``hce_keccak_round_masked`` holds 320 rows and
the linear layers of both shares.

Timing per block: L, one wait cycle (the PRNG refills its window, below), then N and C for 24
rounds: 50 eclk from one permutation start to the next, against the option's target of 80 eclk
per 1088-bit SHAKE256 rate block (the unmasked core keeps 24 eclk per block, target 28).

Fresh randomness
----------------

One fresh bit per AND gate of chi per round, shared by the gate's two cross-domain products:
1,600 bits in each N cycle, none in C, and 1,600 bits for the refresh in each L cycle. Per
permutation 25 x 1,600 = 40,000 bits; on average 800 bits per eclk. First-order DOM needs one
fresh bit per AND of two independently shared inputs; chi's inputs of one row are not
independently shared (they share masks through theta), so the bits are not reused across the
gates of a row or across rounds, and the refresh at every permutation start makes the shares of
the absorbed words independent of those of the state. Without ``z`` each compressed share of
chi stays uniform bit by bit, but the sharing of a row is no longer uniform (with ``a``'s row
all ones the parity of ``q0``'s row is constant) and a flop that goes from ``a0`` to ``q0``
toggles with ``not b0 and c``: the leakage test's transition samples see that.

PRNG (``hce_prng``)
-------------------

One per core. Thirteen Trivium instances (De Canniere and Preneel, "Trivium Specifications",
eSTREAM, 2005), each stepped 64 times per cycle: Trivium's shortest distance from a feedback
input to a tap is 66 positions, so 64 steps per cycle need no chained logic (about one AND and
four XORs per output bit). 13 x 64 = 832 bits per cycle fill one half of a 1,664-bit window;
the halves alternate. A take (an L or N cycle) consumes the low 1,600 bits; the window is ready
again once both halves have been rewritten since the last take, two cycles later, so no bit is
ever used twice. A keystream generator is chosen over LFSRs because the bits of an LFSR satisfy
fixed linear relations across cycles that let a combination of leakages from several cycles
unmask a value; Trivium is nonlinear, has an 80-bit key and 288 bits of state, and needs no
Keccak (which would share the datapath it protects).

Seeding: a seed is 26 words of 64 bits, two per instance: word 2k is key bits 1..64 of instance
k; word 2k + 1 gives key bits 65..80 (its bits 15:0) and IV bits 1..48 (bits 63:16); IV bits
49..56 are the instance number and 57..80 zero. After the last word the generator runs Trivium's
4 x 288 initialization steps (18 cycles) and two fill cycles, then reports ready. A seed word
equal to the word before it is counted (``seed_rep_o`` pulses; the top level raises
ERR_CAUSE_ENTROPY). Reseed: after ``reseed_perms_i`` permutation starts (0: never) the
generator asks for a new seed (``seed_req_o``) and is not ready at the next permutation start
until the new seed is loaded and initialized; a permutation that has started finishes on the
old seed. Before the first seed the generator is not ready.

Wait
----

A masked permutation starts only when the PRNG is ready; an N cycle runs only when the PRNG is
ready, and the round waits otherwise (the share banks and the DOM registers hold). There is no
unmasked fallback: a masked job whose core has no seed waits, and the other cores and the
unmasked jobs of the same core's queue order run as before. The core's ``rnd_wait_o`` is high
in every cycle in which an N cycle or the start of a masked block or permutation waits for
the PRNG (the controller's command is otherwise ready to start).

Time-out: the cluster counts the cycles in which lane 0's masked job waits (``rnd_wait_o``,
over the whole job, from its acceptance); when the count reaches ENT_TIMEOUT (not 0) the job
ends ENTROPY_TIMEOUT (8'h11), detail 0, with no output, through the lane's kill path (as a
sequencer error: the sequencer, padding unit and core drop the job). Once lane 0's job has
ended (abort, time-out or any other kill), its queued and running permutations need no
randomness: they start and run their rounds at once without L, N or C cycles and write
neither share bank, so a core whose PRNG has no seed still drains its command queue; the next
CORE_INIT sets the flag of the next job.

Digest copy
-----------

The core offers both shares of rate lanes 0..20 (``dig_words_o`` share 0, ``dig_shr1_o``
share 1). The squeeze unit (``hce_squeeze`` with MASKED_KECCAK) keeps a second copy register for
share 1, selects the output word from each share alone, clears the bytes past the count in each,
and joins the two only as the word enters its output register: only bytes that leave as output
are ever combined. In this release the save port still reads the joined state (share 0 xor
share 1) of a masked job, and CHAIN and TREE feedback, which would take the joined words, is not
built for masked jobs; specified: a masked save writes both shares, and feedback stays shared.

Entropy input and registers
---------------------------

Built:

- Port group at the end of ``hce_top``'s port list (aclk), after ``inj_en_i``:
  ``ent_valid_i``, ``ent_ready_o``, ``ent_data_i`` (ENT_W = 32 or 64 bits, a parameter of
  ``hce_top``, from the SoC's entropy distribution network). With ENT_W = 32 two words are
  paired on the aclk side in ``hce_cdc`` (the first in bits 31:0); the 64-bit words cross to
  eclk through ``hce_async_fifo`` (8 entries). Without MASKED_KECCAK the crossing is not built
  and ``ent_ready_o`` is 0.
- Seed distribution (``hce_ent_dist``, eclk): a core whose PRNG asks for a seed
  (``seed_req_o``) and can take a word is granted round robin and keeps the grant while it
  asks, so the 26 words of one seed go to one core in order; the word is offered to the
  granted core only (its ``seed_valid_i`` also wakes its cluster's idle clock gate). A core
  that is due a reseed asks only between permutations, so a grant never waits on a running
  permutation.
- Engine registers (from ENG_REG_BASE; the register map has the fields): 0x40 ENT_STATUS (per
  core: seeded, reseed pending, waiting), 0x44 ENT_WAITS (core-cycles in which a masked round
  or start waited for the PRNG, summed over the cores, saturating), 0x48 ENT_TIMEOUT (eclk
  cycles a masked job may wait over its run, 0 = no time-out; at expiry the job ends
  ST_ENTROPY_TIMEOUT, 8'h11), 0x4C RESEED_PERMS (permutations per seed, to every core's
  ``reseed_perms_i``), 0x50 ENT_REPEAT (repeated seed words, the cores' ``seed_rep_o``).
- REG_FEATURE bit 18 FEAT_MASKED in a MASKED_KECCAK build. REG_ERR_CAUSE bit 3
  ERR_CAUSE_ENTROPY: a repeated seed word or an entropy time-out; the engine spaces the event
  pulses eight eclk apart (events in between merge) and ``hce_pulse_sync`` takes them to aclk.
- Descriptor byte 2 bit 6 ``masked``: legal in a MASKED_KECCAK build on a one-shot HASH of
  SHA-3, SHAKE or cSHAKE and on a one-shot KMAC or KMACXOF (``hce_qm_decode``); DESC_INVALID
  with detail 3 (reserved flags) everywhere else, and in every build without the option. The
  dispatcher carries it in the core job (``hce_core_job_t.masked``); the cluster holds it for
  lane 0's job (``hce_cluster_msk``).

Built for the keys:

- Key-slot policy bit MASKED_ONLY (policy bit 6, :doc:`key`, Policy table): a job using the
  slot without ``masked`` ends KEY_POLICY; every key request of a lane carries its job's flag.
- Key shares (:doc:`key`, Key shares): each slot holds two SECDED shares in two RAMs; the
  sideband port's second 512-bit share input ``key_data1_i`` (the key is the XOR of the two,
  carried beside the operation through the key-load arbiter and the key-load FIFO); every load
  is split (CSR, share 1 zero) or refreshed (sideband) at load time with 512 bits of the key
  store's own PRNG (``hce_prng``, four Trivium instances, seeded with 8 words by
  ``hce_ent_dist`` as its requester after the cores; a load waits for it, a zeroize never);
  zeroization clears both shares; each share's RAM has its own scrub controller; REG_INJECT bit
  7 SHARE1 sends a ``RAM_KEY`` injection to share 1; share 1's ECC events and scrub reports
  reach the RAS unit through two more sources of the engine's event collector, with RAM id
  ``RAM_KEY`` and word address ``NUM_KEYS x 8 + {slot, word}``.
- A masked job's FETCH beats carry both shares; the cluster's beat buffer and the padding unit
  carry share 1 beside share 0 (:doc:`padding`, Key shares) into block-buffer share 1, so the
  key's shares meet only in the permutation's share banks, never in one gate. An unmasked job's
  FETCH gets the joined key in share 0 and zero in share 1 (the key store XORs the shares in
  its beat path for it): unmasked jobs are not masked, and their absorb stays the one of a
  build without the option.

Specified, not built (Not built in this release below):

- Masked session parts, masked CHAIN and TREE jobs (the flag gives DESC_INVALID on them).
- Sessions: a masked context holds both shares (2 x 25 words and metadata), its metadata marks
  it masked; a masked context restored by an unmasked descriptor, or the other way round, ends
  CTX_INVALID.
- Error-log RAM id 8 RAM_SHARE_BANK (share-bank parity; ``NUM_RAM_IDS`` 9) and the
  share-bank injection target (REG_INJECT with RAM_SHARE_BANK flips a share-bank bit of the
  core in [9:8]). Today a share-bank parity error of a masked job is reported with the state
  bank's id (``RAM_STATE_BANK``), and the core's share-bank injection input is tied off.

Leakage test
------------

Fixed-versus-random KMAC256 at the core bench (``test_core_leak``): 2,000 runs, each a fresh
seed, the same customization block and message, a fixed 32-byte key in one set and a random key
in the other, key words shared by the bench with fresh random bits. Samples, per run, of every
bit of both share banks, both block-buffer shares (the key path registers of the core) and the
four DOM registers of every row:

- K: the cycle of the key block's CORE_BLOCK start (both block-buffer shares hold the key
  block);
- L1: the cycle after it (the banks hold the refreshed, absorbed and linearly mixed state);
- N0: the cycle after round 0's N cycle (the DOM registers);
- C0: the cycle after round 0's C cycle;
- N23 and C23: the same for round 23 of the key block's permutation.

Each bit's value at each sample and each flop's transition from one sample to the next of the
same register (K to L1 for the banks, N23 to C23 for the banks, N0 to N23 is not a transition)
is one test; Welch's t of the two sets must lie within +-4.5 for every one. Two deliberate test
bugs, applied to a copy of the tree by ``dv/unit/core/leak_mutants.tsv``, must make it fail: the
key joined at the core input (share 1 zero), and the chi randomness tied to zero.

Not built in this release
-------------------------

- Top level: masked sessions (two-share save and restore, the masked mark in the
  metadata and CTX_INVALID on a mismatch; the flag is DESC_INVALID on session parts), masked
  CHAIN and TREE with two-share feedback (DESC_INVALID), the RAM_SHARE_BANK error-log id and
  the share-bank injection target in the register map, and these top-level tests of the
  acceptance list: MASKED_ONLY refusal, masked and unmasked sessions refusing each other, a
  zeroize racing a masked KMAC job, injection into both shares, masked sessions, CHAIN and
  TREE (the top-level tests of MASKED_ONLY, key shares, zeroize and injection are written from
  this page apart from the RTL, ``test_masked_keys*``).
- Core: the masked save reads the joined state and a restore or a CORE_INIT with mid loads the
  state into share 0 with share 1 zero (the next permutation start refreshes the sharing).
