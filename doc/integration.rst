Integration
===========

This page is for the SoC integrator: how to compile the block, which clocks and resets it
needs, its parameters, its ports and interrupts, and the fixed values of the ports and paths
that have no unit behind them.

File lists
----------

``rtl/hce.f`` lists the whole design in compile order (package, technology wrappers, common cells,
then the units: core, cluster, CSR, queue manager, RAS, DMA, engine front end, top). The top level
is structural: ``hce_top`` holds ``hce_reset``, ``hce_bus_top`` (the aclk domain: CSR block with
the RAS unit, queue manager, engine command mux, and ``hce_bus_dma`` with the read DMA, write DMA,
completion writer and AXI port mux), ``hce_cdc`` (every crossing) and ``hce_eng_top`` (the eclk
domain: dispatcher, core clusters, arbiters, engine registers, RAS event collector).
``rtl/cfg/datacenter_rot.f`` and ``rtl/cfg/secure_boot.f`` hold only ``-G`` parameter overrides of
``hce_top``; the defaults of ``hce_top`` are the Datacenter-RoT values, so ``datacenter_rot.f``
restates them. Examples::

  verilator --lint-only -Wall lint/*.vlt -F rtl/hce.f -F rtl/cfg/secure_boot.f --top-module hce_top
  slang -F rtl/hce.f -F rtl/cfg/secure_boot.f --top hce_top
  yosys -p "read_slang -F rtl/hce.f -F rtl/cfg/secure_boot.f --top hce_top; \
            hierarchy -check -top hce_top; proc; flatten; opt_clean; check -assert; \
            select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; stat"

The protocol checkers bind into the design from ``dv/assert`` (``hce_top_bind.sv`` for the
top level: ``hce_top``, ``hce_bus_top``, ``hce_cdc``, ``hce_eng_top`` and ``hce_dispatcher``;
``hce_common_bind.sv`` for the common cells; one bind file per unit for the others); they are
for simulation only. Every bind names a module, not an instance path, so they hold for any
instance of the block.

Clocks
------

.. list-table::
   :header-rows: 1

   * - Clock
     - Reference
     - Drives
   * - ``aclk``
     - 500 MHz
     - AXI4 manager, AXI4-Lite subordinate, key sideband port, interrupts; CSR block, RAS
       unit, queue manager, read DMA, write DMA, completion writer, AXI port mux
   * - ``eclk``
     - 400 MHz
     - dispatcher, core clusters, read-command and output arbiters, engine registers

The two clocks are asynchronous to each other. Every signal between them goes through
``hce_cdc``: Gray-pointer asynchronous FIFOs (engine commands a->e depth 4, read data per
stream a->e depth 8, read commands e->a depth 4, output words e->a depth 8, RAS events e->a
depth 4) and request/acknowledge handshakes (CSR request a->e, CSR response e->a). Timing
constraints for the crossings:

* every two-flop synchronizer (``hce_tech_sync_cell``) input is a false path from the other
  clock;
* the FIFO storage read in the other domain and the data registers of ``hce_req_ack_sync``
  are stable while their synchronized pointer or request crosses: constrain them with a
  maximum delay of one period of the reading clock, without hold checks across the clocks;
* the Gray pointers must arrive within one period of the reading clock with their bits
  skewed by less than one period (set a maximum delay and bus skew on them).

Resets
------

``aresetn`` and ``eresetn`` are active low and may be asserted at any time, asynchronously.
``hce_reset`` holds each domain in reset while either input is low (at once for ``aresetn``; for
``eresetn`` after the port handshake below) and releases it synchronously two edges of its own
clock after both inputs are high. Both sides of every crossing are therefore in reset together,
which the crossings require. A reset under traffic discards every job in flight and writes no
completion for them; after it the engine is idle with every queue disabled and all configuration
registers at their reset values. Hold a reset input low for at least two cycles of the slower
clock while both clocks run.

The AXI4 manager port is reset by ``aresetn`` only (``hce_reset`` output ``arst_port_no``, a third
``hce_rst_sync`` on ``aresetn``). With ``aresetn`` asserted the port and both domains restart from
idle at once (asynchronous assertion), so the interconnect must be reset with it (or quiesced
before it). ``eresetn`` alone is a reset request served by the AXI port guard before either
internal reset asserts (AXI page, Reset): ``eresetn`` is synchronized into aclk
(``hce_sync_2ff``), the guard stops granting new transactions, lets the W bursts of granted AWs
finish with their data and waits until every granted request is offered on the port, then sets its
acknowledge flop; the acknowledge asserts the aclk domain's reset (``hce_rst_sync``, driven from
that flop, so the assertion is timed like an aclk path and no port register samples a changing
signal), and the eclk domain's reset follows the aclk one (its ``hce_rst_sync`` takes the internal
aclk reset as an input), so both sides of every crossing are in reset together. The acknowledge
clears once ``eresetn`` is high again (synchronized); each domain then leaves reset two edges of
its own clock later (eclk after aclk). After the internal reset the port drains: it takes and
drops the responses of every transaction outstanding at the reset before it issues new ones.
Latency from ``eresetn`` low to both internal resets asserted: at most 24 aclk cycles with WREADY
high (3 for the synchronizer and the stop flag, up to 20 for the owed W beats, 1 for the
acknowledge); with the port stalled it waits for the interconnect to take the owed W beats and the
requests in the skid entries. The port rules of a reset (responses of earlier transactions taken
and dropped, no new request until they are in) apply from the acknowledge on; transactions granted
between the ``eresetn`` edge and the stop (at most the 3-cycle synchronizer window) are part of
the earlier ones. Consequences for the integrator: the engine domain does not enter reset at the
``eresetn`` edge but within that latency, aclk must run for ``eresetn`` to take effect (with aclk
stopped, assert ``aresetn`` as well), and an ``eresetn`` pulse of at least two cycles of the
slower clock always completes the sequence.

The AXI4-Lite subordinate port is reset by ``aresetn`` only as well (``hce_csr`` input
``port_rst_ni``, the same ``arst_port_no``); the registers behind it follow either reset. With
``eresetn`` alone the port completes every transaction open at the reset with a normal
handshake: a response already offered stays offered; an access accepted but not yet answered,
a forwarded access whose response was cut by the reset, and every access that arrives while the
registers are in reset (and for three aclk cycles after the release) answer SLVERR, reads with
data 0, writes without effect (Register map, Accesses during an engine-domain reset). The
AXI4-Lite manager needs no reset and no quiescing for an engine-only reset. The edge at which
the registers' reset asserts is a reset-domain crossing for the port's registers, as for the
AXI4 port: a port register may go metastable at that edge and resolves within the cycle; either
value gives a legal response.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Datacenter-RoT
     - Secure-boot
   * - ``NUM_CORES``
     - 1..4
     - 4
     - 1
   * - ``NUM_QUEUES``
     - 1..8
     - 8
     - 2
   * - ``NUM_CONTEXTS``
     - 4..64
     - 64
     - 4
   * - ``NUM_KEYS``
     - 2..16
     - 16
     - 2
   * - ``AXI_DATA_W``
     - 64 or 128
     - 128
     - 64
   * - ``RD_OUTSTANDING``
     - 2..16, power of 2
     - 16
     - 2
   * - ``RD_BUF_BYTES``
     - 512..4096
     - 4096
     - 512
   * - ``WR_OUTSTANDING``
     - 2..8
     - 8
     - 2
   * - ``PREFETCH_PER_QUEUE``
     - 4
     - 4
     - 4
   * - ``TREE_STACK_ENTRIES``
     - 64
     - 64
     - 64
   * - ``DISPATCH_WINDOW``
     - 4..16
     - 16
     - 4

``hce_top`` checks every parameter at elaboration; an out-of-range value stops elaboration
with an error. The units check the parameters they take as well.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``aclk``, ``aresetn``
     - in
     - 1
     - bus clock and its reset (active low)
   * - ``eclk``, ``eresetn``
     - in
     - 1
     - engine clock and its reset (active low)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - --
     - --
     - AXI4 manager write channels: ``awid`` 6, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3,
       ``awburst`` 2 (INCR), ``awlock`` 1 (0), ``awcache`` 4 (0011), ``awprot`` 3 (000),
       ``awqos`` 4 (0); ``wdata`` ``AXI_DATA_W``, ``wstrb`` ``AXI_DATA_W/8``, ``wlast``;
       ``bid`` 6, ``bresp`` 2
   * - ``m_axi_ar*``, ``m_axi_r*``
     - --
     - --
     - AXI4 manager read channels, same widths and fixed values as the write channels;
       ``rdata`` ``AXI_DATA_W``
   * - ``s_axil_*``
     - --
     - --
     - AXI4-Lite subordinate: ``awaddr``/``araddr`` ``CSR_ADDR_W`` (14, byte address),
       ``awprot``/``arprot`` 3, ``wdata``/``rdata`` 32, ``wstrb`` 4, ``bresp``/``rresp`` 2
   * - ``key_valid_i``, ``key_ready_o``
     - in, out
     - 1
     - key sideband handshake (aclk); the key manager holds valid and the payload until ready
   * - ``key_slot_i``
     - in
     - 8 (``KEY_ID_W``)
     - key slot; the port has the package's fixed slot width in every configuration (as the
       key-load payload and ``REG_KEY_CTRL``); an offer naming a slot at or above
       ``NUM_KEYS`` is taken at once and dropped
   * - ``key_data_i``
     - in
     - 512
     - key bytes, byte 0 in bits 7:0
   * - ``key_len_i``
     - in
     - 7
     - key length in bytes, 0..64 (more is taken as 64); ignored for a zeroize
   * - ``key_policy_i``
     - in
     - 8
     - ``hce_key_policy_t``; bit 0 (``sideband``) is set by the block for every sideband load
   * - ``key_zeroize_i``
     - in
     - 1
     - zeroize the slot instead of loading it
   * - ``irq_cq_o``
     - out
     - ``NUM_QUEUES``
     - completion interrupt per queue (aclk, level, from ``INTR_STATUS``)
   * - ``irq_err_o``
     - out
     - 1
     - error interrupt (aclk, level)
   * - ``inj_en_i``
     - in
     - 1
     - error-injection enable from the SoC's life-cycle controller (asynchronous level from one
       of its flops, synchronized into both domains; 1 = injection allowed, tie to 0 in a
       production life cycle; register map, Locks)
   * - ``ent_valid_i``
     - in
     - 1
     - entropy word offered (aclk) by the SoC's entropy distribution network; a build without
       MASKED_KECCAK never takes a word (tie to 0)
   * - ``ent_ready_o``
     - out
     - 1
     - entropy word taken at this aclk edge (always 0 without MASKED_KECCAK)
   * - ``ent_data_i``
     - in
     - ``ENT_W`` (32 or 64)
     - entropy word; with ENT_W = 32 two words form one 64-bit seed word, the first in bits
       31:0 (the masking page, Entropy input and registers)
   * - ``key_data1_i``
     - in
     - 512 (``KEY_W``)
     - share 1 of the sideband key, with ``key_valid_i`` and the other key fields: the key is
       ``key_data_i xor key_data1_i`` (:doc:`units/key`, Key shares). Only MASKED_KECCAK builds
       use it; other builds ignore it (tie to 0, or drive it 0 with a key manager that gives
       one share)
   * - ``s_axis_tvalid``, ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``, ``s_axis_tid``
     - in
     - 1, ``AXI_DATA_W``, ``AXI_DATA_W``/8, 1, 4
     - AXI4-Stream subordinate of the inline path (aclk; :doc:`units/inline`, Interfaces). Tie
       ``s_axis_tvalid`` low in a build with ``INLINE_EN`` = 0
   * - ``s_axis_tready``
     - out
     - 1
     - inline input ready; constant 0 with ``INLINE_EN`` = 0
   * - ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tid``,
       ``m_axis_tuser``
     - out
     - 1, ``AXI_DATA_W``, ``AXI_DATA_W``/8, 1, 4, 10
     - AXI4-Stream manager of the inline path (aclk); TUSER [0] digest beat, [8:1] status,
       [9] poison; constant 0 with ``INLINE_EN`` = 0
   * - ``m_axis_tready``
     - in
     - 1
     - inline output ready; tie high in a build with ``INLINE_EN`` = 0

The AXI4 manager uses the ID map of the package: bits [5:4] the class (0 data, 1 descriptor
read or completion record write, 2 node-stack spill write; spill reads are class 0 reads of the
read DMA), bits [3:0] the index within the class.
All bursts are INCR with the full data width and never cross a 4 KiB boundary.

Key sideband port
-----------------

The SoC key manager offers one operation at a time: ``key_valid_i`` with slot, key, length,
policy and ``key_zeroize_i``, held until ``key_ready_o`` is high at an aclk edge (the key
manager may clear its copy then). The key-load arbiter takes the sideband port and the CSR
staging register (``KEY_CTRL`` commit, ``KEY_ZEROIZE``) in round robin into the key-load FIFO
(4 entries, aclk to eclk), so neither source starves the other and each source's operations
reach the key store in their own order. ``key_ready_o`` is a flop: the arbiter's sideband input
register is empty (high again in the aclk cycle after the register's operation entered the
FIFO, so one sideband operation per two aclk cycles at most); no combinational path runs from
``key_valid_i`` to it. It stays low while the FIFO is full or the CSR staging register has the
turn; the key store sets aside an operation that waits for the jobs holding its slot, so the
FIFO fills only behind a second operation of such a slot (Key store page). An offer for a slot at or
above ``NUM_KEYS`` is taken in its cycle and changes nothing. Software sees the result in
``KEY_STATUS`` and ``KEY_PENDING``; no register returns key bits. The FIFO zeroes each entry
once it has been read, so no key bit stays in it.

Interrupts
----------

``irq_cq_o[q]`` is high while queue ``q``'s bit is set in both ``INTR_RAW`` and
``INTR_MASK``; it is raised after the BRESP of a completion record whose descriptor asked for
an interrupt. ``irq_err_o`` is high while the error bit is set and enabled; it is raised when
an error-log record is written. Both are levels in the aclk domain; software clears the raw
bits with a write of ones to ``INTR_RAW``.

Ports and paths without a unit
------------------------------

Every port and path of the block has its unit. Node-stack spill writes leave through the write
DMA (AWID class 2, index = core) and spill reads through the read DMA, which holds each until
the write DMA has the BRESPs of the spill writes before it; the AXI port mux's own spill
clients are tied idle in ``hce_bus_dma``. Injection reaches every RAM id: the read reorder
buffer and the descriptor buffer in the bus domain, the state banks, the context store, the key
store and the node stacks through the CSR crossing and the engine registers
(:doc:`interfaces`, *Engine-domain injection and scrub control*).

Synthesis and timing
--------------------

``make synth`` synthesizes the whole ``hce_top`` with the Datacenter-RoT parameters
(``rtl/hce.f`` and ``rtl/cfg/datacenter_rot.f``) for ASAP7 and times it with OpenSTA at the
RVT slow corner (``SS`` libraries), before placement: ideal clocks, no wire load, data pins
only. It needs ``FLOW_HOME`` (the OpenROAD flow with the ASAP7 platform), Yosys with
``read_slang`` and ``sta``, and writes everything to ``$(BUILD)/synth/hce_top``. The script is
``syn/synth_unit.sh hce_top rtl/hce.f,rtl/cfg/datacenter_rot.f top`` with ``syn/synth.tcl``,
``syn/sta.tcl`` and ``syn/hce.sdc``; ``make synth-core`` and ``make synth-qm`` run the same
scripts on one unit. The target prints the cells (total, flops, per unit), the worst setup
slack, TNS and worst path per clock and the worst hold slack, and fails on a missing or empty
report, an OpenSTA error, a missing figure, or negative setup or hold slack.
``SYN_STA_ONLY=1`` times the netlist of the previous run again without synthesizing it.

Flow. Yosys elaborates with slang (``--keep-hierarchy``), then runs the steps of the
reference flow with ``SYNTH_ARGS = -noabc``: coarse synthesis without ABC, Kogge-Stone carry
look-ahead, flop mapping to the sequential library, ABC speed mapping for the clock period,
tie cells. Each unit is kept as its own module (``keep_hierarchy``) and flattened inside:
the four core clusters, dispatcher, engine registers, output, read-command and RAS-event
arbiters (eclk; ABC maps them for 2,500 ps), queue manager, read DMA, write DMA, completion
writer, AXI port mux, CSR block with the RAS unit, engine command mux, ``hce_cdc`` and
``hce_reset`` (ABC maps them and the top-level glue for 2,000 ps). Optimization does not
cross a unit boundary; the timing does, as OpenSTA reads the hierarchical netlist. ABC maps
the design in two processes (the clusters other than cluster 3; cluster 3 with everything
else) on a checkpoint of the coarse netlist, and a last step joins them.

RAM macros. Every ``hce_tech_ram_1p`` and ``hce_tech_ram_2p`` instance is kept as a black box
(slang ``--blackboxed-module``) and renamed after its kind and size,
``hce_tech_ram_2p_<depth>x<width>``; ``syn/synth.tcl`` writes one liberty cell per size to
``ram/`` in the build folder and lists the instances in ``ram/macros.rpt``. The liberty cell
has the interface timing of the platform's fakeram and fakeregfile models: 218 ps from the
clock to read data, 50 ps setup and 50 ps hold on every input, 5 fF per input, 25 fF on the
clock, read-data transition 9 ps to 227 ps over 5 fF to 500 fF, 157 ps minimum period, and
0.042 um2 per bit (the fakeram7 density). The platform has no macro of the wrapper sizes
(and its fakeram is one-port without write mask), so the stub stands in for the macro the
integrator generates: paths into and out of a RAM are timed as to and from a real macro, not
left as unconstrained boundaries. The platform gives one set of fakeram figures; they are used
unchanged at the slow corner.

Constraints (``syn/hce.sdc``, ``syn/sta.tcl``):

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clocks
     - ``aclk`` 2,000 ps on port ``aclk``, ``eclk`` 2,500 ps on port ``eclk``, uncertainty:
       setup 2 % of the period (40 ps, 50 ps), hold 20 ps
     - the requirements' frequencies; the uncertainty stands for jitter and skew before
       clock-tree synthesis
   * - port delays
     - every input and output except the clocks, against ``aclk``: input delay 600 ps maximum
       (30 % of the period), 30 ps minimum; output delay 1,400 ps maximum (70 %), 0 minimum
     - every top-level port (AXI4, AXI4-Lite, key sideband, interrupts) is in the aclk domain.
       The block takes its inputs at 30 % of the cycle and gives its outputs by 30 %, so the
       SoC's flop-to-port logic before an input and its port-to-flop logic after an output must
       fit in 30 % and 70 % of the cycle; a direct path from an input to an output has 0 ps.
       The minimum input delay is the smallest clock-to-Q of an ASAP7 flop at BC (DFFHQNx1,
       32.2 ps at its table's smallest slew and load, rounded down), the minimum output delay
       0: a neighbour flop with no logic or wire before or after the port, so hold is checked
       at every port
   * - ``inj_en_i``
     - no hold check from the port (``set_false_path -hold``); setup bounded by its port delay
     - the life-cycle injection enable is asynchronous to both clocks and enters only through
       the two-flop synchronizers of ``hce_cdc``, one per domain
   * - crossings
     - ``set_max_delay -ignore_clock_latency`` of one destination period (2,500 ps aclk to
       eclk, 2,000 ps eclk to aclk); no hold check between the clocks
     - the clocks are asynchronous and every crossing goes through ``hce_cdc`` (synchronizer
       cells, Gray-pointer FIFOs, request/acknowledge registers); bounding the paths instead of
       cutting them keeps the FIFO storage reads, the request/acknowledge data and the Gray
       pointer bits within one destination cycle, which the synchronization relies on (this
       is stricter than the false path on synchronizer inputs listed under Clocks)
   * - resets
     - false paths from ``aresetn`` and ``eresetn`` and from the output flops of the reset
       synchronizers in ``u_reset`` (``arst_no``, ``arst_port_no``, ``erst_no``)
     - before placement the reset nets are unbuffered (one net drives every flop of its
       domain); recovery and removal are timed after reset-tree buffering in the layout flow
   * - constraint check
     - ``check_setup``: no unclocked flop, unconstrained endpoint or port without a delay,
       except the first flop of the synchronizer of ``eresetn`` (the reset request to the port
       guard), whose only input path starts at a reset port
     - a missing constraint would hide a path; an asynchronous input into a synchronizer has
       nothing to time

Figures of ``make synth`` on main's RTL, before placement, with the port budgets of the
constraints below (inputs 30 % and outputs 70 % of the aclk period, minimum 30 ps and 0). Cells
are ASAP7 standard cells; the RAM macros are counted apart.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - whole block
     - 1,135,124 cells (135,532 flops), area 168,519 um2 with the macros
   * - RAM macros
     - 15: ``hce_tech_ram_2p_4096x72`` (context store), ``hce_tech_ram_1p_128x72`` (key
       store), 4 x ``hce_tech_ram_2p_512x72`` (node stacks), 4 x ``hce_tech_ram_2p_32x64``
       (tree templates), ``hce_tech_ram_2p_256x138`` (read reorder buffer), 4 x
       ``hce_tech_ram_2p_32x137`` (descriptor buffer)
   * - per unit (cells)
     - cluster 185,171 to 186,149 each, ``hce_cdc`` 81,523, read DMA 76,433, write DMA 51,193,
       queue manager 47,841, dispatcher 41,530, CSR block with RAS 31,147, key store 16,878,
       completion writer 13,848, RAS event collector 9,632, context store 8,442, AXI port mux
       4,893, top-level glue 3,922, engine registers 2,910, output arbiter 1,261, engine
       command mux 652, read-command arbiter 312, reset 19
   * - aclk setup
     - worst slack +191.3 ps, TNS 0: ``m_axi_bid[1]`` into the write DMA's job-completion
       output (``u_wdma/job_cpl_o[16]``), a path from an input port (input delay 30 %)
   * - eclk setup
     - worst slack +177.8 ps, TNS 0: the padding lane's phase register into the cluster's
       session context (``u_pad.gen_lane[0].u_lane.phase_q[2]`` to ``pad_ctx_sess[126]``)
   * - hold
     - worst slack +21.0 ps (aclk), +47.2 ps (eclk); ideal clocks, no hold buffers
   * - run
     - about two and a half hours on a machine shared with the layout run and CI

The previous run of the target, before the chain and tree sequencers and the MAC passes were in
the clusters, measured 711,180 cells (91,248 flops) and seven RAM macros, aclk +386 ps and eclk
+466 ps (clusters 88,819 to 89,705 cells each).

The previous run of the target, before the key store, measured 673,604 cells (85,672 flops)
and six RAM macros, aclk +367 ps and eclk +386 ps.

An earlier run of the target, on the design before the register slice, missed aclk by -331 ps
(TNS -13,974 ps), all failing endpoints in the queue manager's queue counters: the path ran
from the launch FIFO head through the direct-completion channel to the completion writer, its
AW request through the AXI port mux's arbitration, and back as ``dcpl_ready`` to the queue
manager, one combinational path through three units. The fix is in ``hce_bus_dma``: a register
slice (``hce_skid_buf`` ``u_dcpl_reg``) on the direct-completion channel gives the queue manager
a registered ready and the writer a registered valid and data (one cycle more on direct
completions, full rate). On the design before the context store and the bus-domain changes the
target measured 548,141 cells (75,364 flops), aclk +24 ps and eclk +300 ps.

Layout (``make pnr``)
---------------------

``make pnr`` lays out the Secure-boot configuration (``rtl/cfg/secure_boot.f``, the smallest
shipped one) with the stock OpenROAD flow for ASAP7 (``FLOW_HOME``), unit by unit: the
synthesized Secure-boot design is well over 40,000 cells, more than one layout on this kind of
machine takes. It runs outside the per-landing CI (hours). Files:

- ``syn/pnr/units.txt``: the layout units, one a line: name, instance path in the Secure-boot
  top level, clock domain, core utilization. Every distinct unit of the top level appears once;
  a repeated unit (the same module and parameters: one queue of the two, one descriptor-buffer
  bank of the eight, one read-data stream FIFO of the two, one tree message builder of the
  two) once; the two padding lanes differ in ``LANE`` and are two units. Optional columns and
  ``ports`` lines give port-delay budgets, ``glue`` lines the levels split into units and
  ``none`` lines an instance left out, with its reason. A unit over about 25,000 cells is split
  along its own submodules: the core
  cluster (about 158,000 cells), and inside it the unified core and the tree sequencer; the
  queue manager (60,236 cells after the flow's synthesis), and inside it the descriptor buffer
  (41,343 cells: one SECDED bank of the eight and the scrubber); and the crossings ``hce_cdc``
  (35,652 cells, split into its FIFOs and request/acknowledge synchronizers, clock ``a2e`` or
  ``e2a``).
- ``syn/pnr/check_units.py``: ``make pnr`` runs it first and lays out no unit when it fails
  (``make pnr-check`` runs it alone). It reads slang's AST of the whole Secure-boot top level
  and fails, listing every problem, on an instance that ``units.txt`` does not cover. Covered
  are a unit and everything inside it, a ``glue`` level (a level split into units; its own
  logic is not laid out), a ``none`` entry (left out, its reason in a comment) and a repeat of a
  unit (the same module and non-local parameter values) directly under a glue level. It also
  fails on a unit, glue or none path that is not an instance, a unit, none entry or glue level
  inside a unit, a glue level without a child instance, and a line it can't parse.
- ``syn/pnr/config.mk``: the one flow configuration of every unit (``SYNTH_HDL_FRONTEND =
  slang``, ``SYNTH_ARGS = -noabc``, an empty ``ADDER_MAP_FILE``, ``CORNERS = WC BC`` with
  ``WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)`` and ``BC`` the same way,
  ``MACRO_PLACE_HALO = 2 2``, the RAM macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
  ``TNS_END_PERCENT = 100``, per-stage metric reports skipped).
- ``syn/pnr/run_unit.sh UNIT``: reads the module and its parameters at that instance from the
  Secure-boot elaboration (slang's AST, ``syn/pnr/unit_info.py``), runs the flow's synthesis,
  sizes a square die (the cell, port-buffer and macro area at the unit's utilization, or the
  edge its ports need, whichever is larger), then the flow through detailed routing into
  ``$(BUILD)/pnr/UNIT``, then ``syn/pnr/unit_report.tcl`` (OpenRCX extraction, both corners).
- ``syn/pnr/report.py``: reads every unit's reports and prints one table (unit, cells, macros,
  area, setup and hold WNS / TNS at WC and BC, router DRC count, the worst port-to-port setup
  slack at WC and hold slack at BC, result: pass, FAIL, not laid out, or no report with the
  flow's last stage log), then the assembled timing's figures. It fails on an unrouted net, a
  router DRC violation, negative setup or hold slack at either corner (a unit's port-to-port
  paths apart), a missing report or report section, a line it can't parse, and a missing
  assembled timing report or negative slack in it. ``make pnr-report`` runs it alone.
- ``syn/pnr/assemble_sta.tcl`` (``make pnr-sta``; ``make pnr`` runs it after the units, before
  ``report.py``): OpenSTA timing of the whole Secure-boot top level at WC and BC (the flow's
  liberty lists, ``syn/hce.sdc``, propagated clocks) on the netlist that
  ``syn/pnr/assemble_netlist.py`` assembles in ``$(BUILD)/pnr/sta``. Each layout unit instance,
  repeats included, takes its unit's routed netlist with its SPEF, else the flow's synthesis
  netlist, else it is synthesized with the glue; the glue levels' own cells are synthesized by
  Yosys (``read_slang --keep-hierarchy``, the unit instances as black boxes), and each unit
  netlist's ports must equal its instance's RTL ports. Writes ``hce_sta.rpt`` (setup and hold
  WNS, TNS and worst path per corner; how many instances are of each kind) and
  ``hce_paths_<corner>.rpt``. It fails on a missing input, a port mismatch, a link error, a
  routed instance without parasitics, a cluster clock that does not pass the clock gate, or a
  constraint problem (unclocked register, unconstrained endpoint, port without delay, loop);
  ``report.py`` judges its slack.
- ``make pnr`` runs ``PNR_JOBS`` units at once (default 1; ``NUM_CORES`` threads each), goes on
  past a unit whose flow fails (its log in ``$(BUILD)/pnr/UNIT.log``), and leaves the verdict to
  ``report.py``. Memory grows with the unit (a 60,000-cell ASAP7 layout takes about 18 GB), so
  with several jobs the largest units are best kept apart in ``PNR_UNITS``.

The sources are those of ``rtl/hce.f`` with the ASAP7 technology list ``rtl/tech/asap7/tech.f``
in place of the generic one: its ``hce_tech_ram_1p`` and ``hce_tech_ram_2p`` build an array of
at most 4,096 bits of flops and tile a larger one from the platform's macros, fakeram7 for the
one-port wrapper and fakeregfile for the 1R1W wrapper (the macro size of least total area,
``Rows`` deep by ``Cols`` wide, write mask all ones, a row-select register and a hold register
that keeps the read word, since the macro output is defined only in the cycle after a read).
Secure-boot uses three macro arrays: the context store's 256 x 72 (4 x fakeregfile_128x64),
the read reorder buffer's 64 x 73 (4 x fakeregfile_32x46) and the node stack's 512 x 72 (8 x
fakeregfile_128x64); the descriptor buffer's eight 8 x 72 banks and the key store's 16 x 72 RAM
are flops. ``rtl/tech/asap7/model`` holds simulation models of the macros written from their LEF
pins and liberty (pessimistic where the liberty gives no behaviour: output unknown after a cycle
without a read, after a read of the word written on the same edge, and after an unknown
control input). ``make test-ram`` runs the unit tests of the RAM users on them: the SECDED
wrappers at 128 words (one- and two-port), the context store and the key store at
Datacenter-RoT sizes (``TECH_F=rtl/tech/asap7/sim.f`` in their Makefiles).

Constraints: ``syn/hce.sdc``, the file of ``make synth``, with additions for the units with two
clocks: in ``hce_reset`` each port is constrained in the domain its name gives (``a_*``,
``arst*``, ``aresetn*``, ``port_*`` to aclk; ``e_*``, ``erst*``, ``eresetn*`` to eclk); in a
crossing cell the ``wr_*`` / ``src_*`` ports belong to the write or source clock and ``rd_*`` /
``dst_*`` to the other, the unit's clock column (``a2e``, ``e2a``) naming which is aclk; a port
of no side is an SDC error, and the crossings are bounded as at the top level. A unit without
a clock port (the Keccak and SHA-2 rounds) is timed against a virtual clock of its domain.
Port delays are budgets of the clock period: the maximum input delay of a port is the share of
the cycle spent before it (in the driving unit), the maximum output delay the share needed
after it (in the receiving unit). By default every unit input has 30 % and every output 70 %,
so at each boundary the driver's flop-to-port logic has 30 % and the receiver's port-to-flop
logic 70 % of one period: the budgets of one flop-to-flop path add up to one period. A line of
``syn/pnr/units.txt`` gives a unit other percentages, and its ``ports`` lines give single ports
other percentages, where a one-cycle path crosses more than one boundary: in the unified core,
the outputs that feed the SHA-2 and Keccak rounds (from flops) are needed at 10 % and the rounds'
results arrive at the state bank at 90 %, leaving 80 % of the cycle to each round (the list in
``units.txt``). A path from an input port straight to an output port (a feedthrough: a
valid, ready or grant passed through a unit's logic) has no budget of its own in the unit
(100 % less both delays, 0 by default): ``unit_report.tcl`` reports its worst slack apart
(``p2p``, shown by ``report.py``) and leaves it out of the unit's figures, and the assembled
timing of the whole top level (``make pnr-sta``) times such paths with their neighbours. The
rule holds at a boundary when the driver's output delay and the receiver's input delay add up
to 100 % or more; it was applied from the instances' connections in ``hce_core`` for the core's
lines and is not checked by a tool. The minimum delay of every input is 30 ps (the smallest
clock-to-Q of an ASAP7 flop at BC) and of every output 0, for a neighbour flop with no logic or
wire between: the flow repairs and checks hold at every port, and a wire from an input straight
to an output meets the 20 ps hold uncertainty. Every port delay is taken from the clock's
arrival at one register of the unit (``-reference_pin``), so after clock-tree synthesis the
neighbour's flop is clocked as the unit's own flops are (as under a balanced clock tree of the
top level); with ideal clocks, or in a unit without a register of the clock, it is taken from
the clock edge. The logic of the
glue levels between units (``glue`` lines of ``units.txt``) is in no unit's budget.
In the layout the resets are buffered and
timed (recovery and removal from the reset ports); no exception is added. Clock uncertainty:
setup 2 % of the period (50 ps eclk, 40 ps aclk), hold 20 ps for both clocks. A hold check
compares a launch and a capture on the same clock edge, so period jitter does not enter it, and
after clock-tree synthesis the skew between launch and capture flop is in the propagated clock
arrivals; the 20 ps covers extraction and on-chip variation. (With the setup figure applied to
hold as well, every flop whose D comes back from its own Q through an enable mux needed a hold
buffer: the RAS event collector's FIFOs took 937 and stopped the flow.) The flow repairs hold to
a further 20 ps (``HOLD_SLACK_MARGIN``). Failing paths are fixed in the RTL, never by relaxing a
clock.

The assembled timing (``make pnr-sta``) times what no unit's budget covers: every path across
unit boundaries with the logic on both sides, the port-to-port paths (feedthroughs) that the
units report apart, and the glue logic between units, against the top-level constraints of
``syn/hce.sdc`` (port delays on the top ports only). A routed unit brings its own clock tree and
parasitics; the glue's wires, the clock and reset nets between units among them, are ideal (no
top-level clock tree, no parasitics; a routed unit's port nets continue in the glue and so lose
their parasitics too), and a unit not yet routed is timed from a synthesis netlist (the flow's,
else one synthesized with the glue) without clock tree or parasitics.

Layout units and results
~~~~~~~~~~~~~~~~~~~~~~~~

Every layout unit, with the module and instance it lays out, its clock, its cells after the
flow's synthesis (standard cells, RAM macros apart) and, where it was routed, the figures of
``syn/pnr/report.py`` (standard cells after routing, buffers and tie cells included; area of
cells and macros; worst setup and hold slack of the unit's paths at WC and BC after OpenRCX
extraction; the worst port-to-port setup slack at WC and hold slack at BC, which the
assembled timing judges; unrouted nets; router DRC violations). The flow's synthesis keeps no
hierarchy, so a unit's cells include its submodules. Measured with ``syn/pnr/run_unit.sh`` and
``syn/pnr/report.py`` on main's RTL with the port budgets, minimum delays and reference pins of
the constraints above, every unit laid out again, smallest units first, three to five at a
time with two threads each, on a machine shared with CI, the synthesis and the gate-level
build (a load of 15 to 22 on 8 cores): 4 to 15 minutes for a unit of up to 2,000 cells.
"Cells after the flow's synthesis" of a unit not laid out comes from the flow's synthesis
alone (``STAGE=synth``, the netlist the assembled timing takes for it). "Not laid out (time)"
marks a unit whose layout was not started or not finished when this was written.

.. pnr-units-begin

.. list-table::
   :header-rows: 1

   * - Unit
     - Module and instance (in ``hce_top``)
     - Clock
     - Cells after the flow's synthesis
     - Routed: cells, area, worst slack of the unit's paths (WC / BC), port-to-port paths (WC setup / BC hold), unrouted nets, DRC
   * - ``reset``
     - ``hce_reset`` ``u_reset``
     - both
     - 19
     - 51 cells, 5.7 um2; setup WC 402.2 / BC 490.1 ps, hold WC 47.1 / BC 21.5 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``out_arb``
     - ``hce_out_arb`` ``u_eng_top.u_out_arb``
     - eclk
     - 628
     - 1,154 cells, 118.4 um2; setup WC 144.3 / BC 441.7 ps, hold WC 39.9 / BC 20.9 ps; port-to-port -465.5 / 41.9 ps; 0 unrouted, 0 DRC
   * - ``ctx_store``
     - ``hce_ctx_store`` ``u_eng_top.u_ctx_store``
     - eclk
     - 4,921
     - not laid out (time)
   * - ``key_store``
     - ``hce_key_store`` ``u_eng_top.u_key_store``
     - eclk
     - 15,113
     - not laid out (time)
   * - ``eng_cmd_mux``
     - ``hce_eng_cmd_mux`` ``u_bus_top.u_eng_cmd_mux``
     - aclk
     - 716
     - 1,834 cells, 167.2 um2; setup WC 96.7 / BC 327.6 ps, hold WC 48.5 / BC 25.6 ps; port-to-port -291.0 / 41.4 ps; 0 unrouted, 0 DRC
   * - ``key_load_arb``
     - ``hce_key_load_arb`` ``u_bus_top.u_key_load_arb``
     - aclk
     - 4,125
     - failed at clock-tree synthesis (sixth run): 539 endpoints with setup violations after CTS, the hold repair stopped at the flow's buffer limit (RSZ-0060) after 1,573 hold buffers
   * - ``dcpl_reg``
     - ``hce_skid_buf`` ``u_bus_top.u_dma.u_dcpl_reg``
     - aclk
     - 661
     - 814 cells, 115.2 um2; setup WC 373.8 / BC 473.8 ps, hold WC 44.5 / BC 24.7 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``eng_regs``
     - ``hce_eng_regs`` ``u_eng_top.u_eng_regs``
     - eclk
     - 1,826
     - 2,227 cells, 273.6 um2; setup WC 421.8 / BC 575.5 ps, hold WC 28.7 / BC 20.4 ps; port-to-port -189.9 / 59.9 ps; 0 unrouted, 0 DRC
   * - ``axi_mux``
     - ``hce_axi_mux`` ``u_bus_top.u_dma.u_axi_mux``
     - aclk
     - 3,805
     - 4,799 cells, 636.2 um2; setup WC 64.5 / BC 330.8 ps, hold WC 28.9 / BC 18.9 ps; port-to-port -310.9 / 55.5 ps; 0 unrouted, 0 DRC (sixth run)
   * - ``ras_evt_arb``
     - ``hce_ras_evt_arb`` ``u_eng_top.u_ras_evt_arb``
     - eclk
     - 4,642
     - not laid out (time)
   * - ``ent_dist``
     - ``hce_ent_dist`` ``u_eng_top.u_ent_dist``
     - eclk
     - 92
     - 55 cells, 7.1 um2; setup WC 483.1 / BC 598.3 ps, hold WC 33.8 / BC 20.1 ps; port-to-port -175.8 / 10.0 ps; 0 unrouted, 0 DRC
   * - ``cplw``
     - ``hce_cplw`` ``u_bus_top.u_dma.u_cplw``
     - aclk
     - 7,466
     - not laid out (time)
   * - ``dispatcher``
     - ``hce_dispatcher`` ``u_eng_top.u_dispatcher``
     - eclk
     - 9,588
     - not laid out (time)
   * - ``wdma``
     - ``hce_wdma`` ``u_bus_top.u_dma.u_wdma``
     - aclk
     - 18,916
     - not laid out (time)
   * - ``rdma``
     - ``hce_rdma`` ``u_bus_top.u_dma.u_rdma``
     - aclk
     - 17,827
     - not laid out (time)
   * - ``csr``
     - ``hce_csr`` ``u_bus_top.u_csr``
     - aclk
     - 21,355
     - not laid out (time)
   * - ``cl_out``
     - ``hce_cluster_out`` ``u_eng_top.gen_cluster[0].u_cluster.u_out``
     - eclk
     - 786
     - 1,276 cells, 152.0 um2; setup WC 335.4 / BC 527.3 ps, hold WC 39.5 / BC 21.7 ps; port-to-port -314.1 / 44.3 ps; 0 unrouted, 0 DRC
   * - ``cl_msk``
     - ``hce_cluster_msk`` ``u_eng_top.gen_cluster[0].u_cluster.u_msk``
     - eclk
     - 53
     - 2 cells, 0.1 um2; setup WC none / BC none ps, hold WC none / BC none ps; port-to-port -50.1 / 10.0 ps; 0 unrouted, 0 DRC
   * - ``cl_sampler``
     - ``hce_sampler`` ``u_eng_top.gen_cluster[0].u_cluster.u_sqz.u_sampler``
     - eclk
     - 20,847
     - not laid out (time)
   * - ``cl_key``
     - ``hce_cluster_key`` ``u_eng_top.gen_cluster[0].u_cluster.u_key``
     - eclk
     - 1,236
     - 1,655 cells, 217.5 um2; setup WC 415.8 / BC 576.3 ps, hold WC 39.9 / BC 20.1 ps; port-to-port -189.3 / 65.1 ps; 0 unrouted, 0 DRC
   * - ``cl_cg``
     - ``hce_cluster_cg`` ``u_eng_top.gen_cluster[0].u_cluster.u_cg``
     - eclk
     - 14
     - 34 cells, 4.2 um2; setup WC 499.1 / BC 603.4 ps, hold WC 34.8 / BC 20.3 ps; port-to-port -166.7 / 50.5 ps; 0 unrouted, 0 DRC
   * - ``cl_issue``
     - ``hce_cluster_issue`` ``u_eng_top.gen_cluster[0].u_cluster.u_lanes.u_issue``
     - eclk
     - 439
     - 660 cells, 78.7 um2; setup WC 325.1 / BC 528.1 ps, hold WC 26.2 / BC 17.4 ps; port-to-port -301.9 / 40.9 ps; 0 unrouted, 0 DRC
   * - ``cl_seq``
     - ``hce_seq`` ``u_eng_top.gen_cluster[0].u_cluster.u_seq``
     - eclk
     - 3,564
     - 4,225 cells, 575.0 um2; setup WC 159.7 / BC 453.1 ps, hold WC 38.7 / BC 23.4 ps; port-to-port -531.1 / 10.0 ps; 0 unrouted, 0 DRC (sixth run)
   * - ``cl_ctx``
     - ``hce_cluster_ctx`` ``u_eng_top.gen_cluster[0].u_cluster.u_lanes.u_ctx``
     - eclk
     - 4,520
     - not laid out (time)
   * - ``cl_ctrl``
     - ``hce_cluster_ctrl`` ``u_eng_top.gen_cluster[0].u_cluster.u_lanes.u_ctrl``
     - eclk
     - 4,836
     - not laid out (time)
   * - ``cl_squeeze``
     - ``hce_squeeze`` ``u_eng_top.gen_cluster[0].u_cluster.u_sqz.u_squeeze``
     - eclk
     - 8,910
     - not laid out (time)
   * - ``cl_pad_wr``
     - ``hce_pad_wr`` ``u_eng_top.gen_cluster[0].u_cluster.u_pad.u_wr``
     - eclk
     - 605
     - 724 cells, 81.6 um2; setup WC 180.7 / BC 442.0 ps, hold WC 50.8 / BC 28.7 ps; port-to-port -153.1 / 50.3 ps; 0 unrouted, 0 DRC
   * - ``cl_pad_lane``
     - ``hce_pad_lane`` ``u_eng_top.gen_cluster[0].u_cluster.u_pad.gen_lane[0].u_lane``
     - eclk
     - 5,177
     - not laid out (time)
   * - ``cl_pad_lane1``
     - ``hce_pad_lane`` ``u_eng_top.gen_cluster[0].u_cluster.u_pad.gen_lane[1].u_lane``
     - eclk
     - 4,983
     - not laid out (time)
   * - ``cl_chain1``
     - ``hce_cts_chain`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_chain[1].u_cts_chain``
     - eclk
     - 4,544
     - not laid out (time)
   * - ``cl_chain0``
     - ``hce_cts_chain`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_chain[0].u_cts_chain``
     - eclk
     - 6,209
     - not laid out (time)
   * - ``tree_fb_fifo``
     - ``hce_sync_fifo`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_fb_fifo``
     - eclk
     - 594
     - 735 cells, 103.8 um2; setup WC 311.0 / BC 521.8 ps, hold WC 34.3 / BC 20.1 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``tree_rd``
     - ``hce_cts_tree_rd`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_rd``
     - eclk
     - 1,476
     - 1,607 cells, 213.0 um2; setup WC 279.1 / BC 509.0 ps, hold WC 35.1 / BC 20.9 ps; port-to-port -297.8 / 10.0 ps; 0 unrouted, 0 DRC
   * - ``tree_out``
     - ``hce_cts_tree_out`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_out``
     - eclk
     - 1,882
     - 1,984 cells, 268.9 um2; setup WC 192.5 / BC 461.7 ps, hold WC 42.2 / BC 18.7 ps; port-to-port -465.7 / 10.0 ps; 0 unrouted, 0 DRC
   * - ``tree_ctl``
     - ``hce_cts_tree_ctl`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_ctl``
     - eclk
     - 5,259
     - not laid out (time)
   * - ``tree_stack``
     - ``hce_cts_tree_stack`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_stack``
     - eclk
     - 4,809
     - not laid out (time)
   * - ``tree_tmpl_ram``
     - ``hce_tech_ram_2p`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.u_tmpl_ram``
     - eclk
     - 10,989
     - not laid out (time)
   * - ``tree_msg``
     - ``hce_cts_tree_msg`` ``u_eng_top.gen_cluster[0].u_cluster.u_cts.gen_tree1.u_cts_tree.gen_msg[0].gen_builder.u_msg``
     - eclk
     - 4,486
     - not laid out (time)
   * - ``core_ctrl``
     - ``hce_core_ctrl`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_ctrl``
     - eclk
     - 1,070
     - 1,525 cells, 175.6 um2; setup WC 37.0 / BC 128.2 ps, hold WC 26.1 / BC 17.3 ps; port-to-port -458.4 / 39.8 ps; 0 unrouted, 0 DRC
   * - ``core_rom``
     - ``hce_core_rom`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_rom``
     - eclk
     - 2,036
     - 2,127 cells, 246.3 um2; setup WC 55.6 / BC 134.1 ps, hold WC 80.9 / BC 29.7 ps; port-to-port -274.9 / 47.6 ps; 0 unrouted, 0 DRC
   * - ``core_sha2_round``
     - ``hce_sha2_round`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_sha2_round``
     - eclk
     - 3,192
     - 3,700 cells, 414.1 um2; setup WC none / BC none ps, hold WC none / BC none ps; port-to-port 495.0 / 47.8 ps; 0 unrouted, 0 DRC
   * - ``core_sha2_sched``
     - ``hce_sha2_sched`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_sha2_sched``
     - eclk
     - 3,629
     - 4,033 cells, 464.4 um2; setup WC 64.5 / BC 137.1 ps, hold WC 58.0 / BC 32.1 ps; port-to-port 204.4 / 66.8 ps; 0 unrouted, 0 DRC (sixth run)
   * - ``core_bbuf``
     - ``hce_core_bbuf`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_bbuf``
     - eclk
     - 33,403
     - stopped in detailed routing (sixth run): 16,888 violations after the router's first iteration, 3 h 25 min after its start
   * - ``core_hreg``
     - ``hce_core_hreg`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_hreg``
     - eclk
     - 8,208
     - not laid out (time)
   * - ``core_mid``
     - ``hce_core_mid`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_mid``
     - eclk
     - 11,670
     - not laid out (time)
   * - ``core_keccak``
     - ``hce_keccak_round`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_keccak_round``
     - eclk
     - 11,985
     - not laid out (time)
   * - ``core_bank``
     - ``hce_core_bank`` ``u_eng_top.gen_cluster[0].u_cluster.u_core.u_bank``
     - eclk
     - 28,529
     - not laid out (time)
   * - ``cdc_cmd_fifo``
     - ``hce_async_fifo`` ``u_cdc.u_cmd_fifo``
     - a2e
     - 12,150
     - not laid out (time)
   * - ``cdc_rd_fifo``
     - ``hce_async_fifo`` ``u_cdc.gen_rd_stream[0].u_rd_fifo``
     - a2e
     - 3,217
     - 3,240 cells, 460.4 um2; setup WC 165.7 / BC 403.2 ps, hold WC 28.5 / BC 17.9 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_key_fifo``
     - ``hce_async_fifo`` ``u_cdc.u_key_fifo``
     - a2e
     - 11,241
     - not laid out (time)
   * - ``cdc_rd_cmd_fifo``
     - ``hce_async_fifo`` ``u_cdc.u_rd_cmd_fifo``
     - e2a
     - 2,099
     - 1,828 cells, 289.1 um2; setup WC 101.5 / BC 335.1 ps, hold WC 39.1 / BC 22.4 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_out_fifo``
     - ``hce_async_fifo`` ``u_cdc.u_out_fifo``
     - e2a
     - 4,425
     - 4,443 cells, 632.6 um2; setup WC 55.8 / BC 299.4 ps, hold WC 34.3 / BC 20.5 ps; port-to-port none / none ps; 0 unrouted, 0 DRC (sixth run)
   * - ``cdc_ras_fifo``
     - ``hce_async_fifo`` ``u_cdc.u_ras_fifo``
     - e2a
     - 577
     - 545 cells, 84.3 um2; setup WC 180.1 / BC 386.7 ps, hold WC 29.8 / BC 17.8 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_csr_req``
     - ``hce_req_ack_sync`` ``u_cdc.u_csr_req_sync``
     - a2e
     - 187
     - 306 cells, 41.6 um2; setup WC 364.6 / BC 470.4 ps, hold WC 42.4 / BC 22.0 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_csr_rsp``
     - ``hce_req_ack_sync`` ``u_cdc.u_csr_rsp_sync``
     - e2a
     - 127
     - 215 cells, 28.3 um2; setup WC 382.3 / BC 478.7 ps, hold WC 42.0 / BC 22.0 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_rew_sync``
     - ``hce_sync_2ff`` ``u_cdc.u_rew_tgl_sync``
     - eclk
     - 81
     - 188 cells, 22.6 um2; setup WC 555.8 / BC 635.7 ps, hold WC 44.0 / BC 21.2 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_spill_sync``
     - ``hce_sync_2ff`` ``u_cdc.u_spill_ret_sync``
     - eclk
     - 16
     - 39 cells, 4.5 um2; setup WC 564.4 / BC 638.9 ps, hold WC 47.0 / BC 22.2 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_inj_a_sync``
     - ``hce_sync_2ff`` ``u_cdc.u_a_inj_en_sync``
     - aclk
     - 5
     - 16 cells, 1.7 um2; setup WC 427.2 / BC 499.9 ps, hold WC 37.8 / BC 20.6 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``cdc_inj_e_sync``
     - ``hce_sync_2ff`` ``u_cdc.u_e_inj_sync``
     - eclk
     - 10
     - 26 cells, 3.0 um2; setup WC 565.1 / BC 639.5 ps, hold WC 36.4 / BC 20.2 ps; port-to-port none / none ps; 0 unrouted, 0 DRC
   * - ``qm_queue``
     - ``hce_qm_queue`` ``u_bus_top.u_qm.gen_queue[0].u_queue``
     - aclk
     - 1,002
     - 1,257 cells, 144.2 um2; setup WC 81.2 / BC 340.5 ps, hold WC 26.1 / BC 17.8 ps; port-to-port -262.1 / 43.0 ps; 0 unrouted, 0 DRC
   * - ``qm_fetch``
     - ``hce_qm_fetch`` ``u_bus_top.u_qm.u_fetch``
     - aclk
     - 3,447
     - 4,304 cells, 603.5 um2; setup WC 71.0 / BC 337.0 ps, hold WC 35.4 / BC 21.6 ps; port-to-port -308.4 / 64.2 ps; 0 unrouted, 0 DRC (sixth run)
   * - ``qm_desc_bank``
     - ``hce_ecc_ram_2p`` ``u_bus_top.u_qm.u_desc_buf.gen_bank[0].u_bank``
     - aclk
     - 4,413
     - 4,399 cells, 628.0 um2; setup WC 383.5 / BC 476.0 ps, hold WC 29.1 / BC 17.4 ps; port-to-port -145.0 / 45.0 ps; 0 unrouted, 0 DRC (sixth run)
   * - ``qm_desc_scrub``
     - ``hce_scrub_ctl`` ``u_bus_top.u_qm.u_desc_buf.u_scrub``
     - aclk
     - 7,816
     - not laid out (time)
   * - ``qm_launch``
     - ``hce_qm_launch`` ``u_bus_top.u_qm.u_launch``
     - aclk
     - 15,502
     - not laid out (time)

.. pnr-units-end

Result (fifth run): ``make pnr`` does not pass. 28 of the 64 layout units are routed with no
unrouted net, no router DRC violation and no negative slack of their own paths at WC and BC after
extraction; none failed those checks; 5 were in layout and 31 not laid out (time) when this was
written: the five in layout ``cl_seq``, ``core_sha2_sched``, ``key_load_arb``, ``qm_fetch``,
``tree_tmpl_ram``; not laid out ``ctx_store``, ``key_store``, ``axi_mux``, ``ras_evt_arb``,
``cplw``, ``dispatcher``, ``wdma``, ``rdma``, ``csr``, ``cl_sampler``, ``cl_ctx``, ``cl_ctrl``,
``cl_squeeze``, ``cl_pad_lane``, ``cl_pad_lane1``, ``cl_chain1``, ``cl_chain0``, ``tree_ctl``,
``tree_stack``, ``tree_msg``, ``core_bbuf``, ``core_hreg``, ``core_mid``, ``core_keccak``,
``core_bank``, ``cdc_cmd_fifo``, ``cdc_key_fifo``, ``cdc_out_fifo``, ``qm_desc_bank``,
``qm_desc_scrub``, ``qm_launch``. The smallest margins of the units' own paths are setup +37.0 ps
(``core_ctrl`` at WC) and hold +17.3 ps (``core_ctrl`` at BC); 15 routed units have a port-to-port
path with negative setup slack against the default budgets (worst -465.7 ps, ``tree_out``), which
the assembled timing judges. The assembled timing (``make pnr-sta``, run when 26 units were routed:
27 instances with their parasitics, 47 from the flow's synthesis netlists of the other 38 units)
fails at both corners: WC setup -37,786.3 ps and hold -38,415.3 ps, BC setup -13,723.1 ps and hold
-15,325.8 ps. These figures come from the units without layout: the clock gate's output buffer
(``cl_cg``, routed) drives the clock pins of every cluster unit that has no clock tree yet (tens of
nanoseconds of clock latency inside the cluster against about 0 outside), and the reset
synchronizers' outputs drive unbuffered reset pins; with every unit laid out the clock pins are
behind their own trees. The misses are listed in the README's known issues.

Sixth run: the 36 units the fifth run had not laid out, on the RTL of commit 5559a39 (the
shipped configurations' RTL of the fifth run's landing) with the committed constraints, the
largest and the smallest first, two at a time with two threads each, on a machine shared with
CI, the length sweep and the gate-level build (a load of 10 to 18 on 8 cores). Rows marked
"(sixth run)" come from it. ``qm_fetch``, ``cl_seq``, ``core_sha2_sched``, ``axi_mux``,
``qm_desc_bank`` and ``cdc_out_fifo`` routed clean (4,000 to 4,800 cells, 24 to 39 minutes
each); ``key_load_arb``
failed at clock-tree synthesis (setup violations at 539 endpoints after CTS, 2,642 port bits on
a 110 um die, and the hold repair stopped at the flow's buffer limit): a second attempt, with
its RTL or budget changed, was not made; ``core_bbuf`` (33,403 cells) was stopped in detailed
routing with 16,888 violations after the first iteration, and 28 units were not laid out
(time). With the fifth run, 34 of the 64 units are routed clean
(their figures from two runs of the same shipped RTL). The assembled timing was not run again
(the fifth run's routed netlists are not on this machine).

Not layout units: ``hce_rdcmd_arb`` (``u_eng_top.u_rdcmd_arb``) is wires only with one cluster
(the flow leaves no cell once it removes the port buffers; a ``none`` line); the glue of the
hierarchy levels that are split (the ``glue`` lines of ``units.txt``: the wiring and the logic
between their units) is laid out only inside a parent, and no parent is laid out here; the
assembled timing synthesizes it without layout. The two padding lanes are two units (``LANE``
0 and 1), as are the two chain sequencers (``TMPL_WORDS`` 8 and 4).

Found by the flow: the round-constant ROM of the core (``hce_core_rom``) is inferred as a
256 x 64 ROM of 16,384 bits, which the flow refuses above 4,096 bits (``SYNTH_MEMORY_MAX_BITS``,
the check that every larger array is behind the RAM wrapper); ``syn/pnr/config.mk`` allows it for
that unit alone, since a ROM of constants maps to gates.

Gate-level checks (``make gl-smoke``, ``make gl-xcheck``)
---------------------------------------------------------

``syn/gl/run.sh`` synthesizes the whole Secure-boot top level into ASAP7 cells with Yosys
(``syn/gl/gl_synth.tcl``: the steps of ``make synth``, flattened, ABC mapping for 2,000 ps,
the ASAP7 RAM wrappers with their macros as black boxes) into ``$(BUILD)/gl/hce_top_gl.v``, and
writes a Verilator view of it (every cell replaced by its liberty function, flattened). Both
checks run outside the per-landing CI (minutes of synthesis and a long Verilator build).

- ``make gl-smoke``: the top-level ``test_smoke`` (one SHA-256 and one SHA3-256 job end to end)
  on the netlist in Verilator, with the macro models (``NETLIST=`` in ``dv/top/Makefile``: no
  assertion binds, only the top-level ports public).
- ``make gl-xcheck``: the netlist in Icarus with the platform's cell models (``*RVT*.v`` and
  ``empty.v``) and the macro models, every flop unknown at the start
  (``dv/top/gl/hce_gl_xcheck_tb.sv``). Both resets are held low for 16 aclk cycles with every
  other input idle, then released; from 32 to 96 aclk cycles after the release every control
  output (the valid and ready of the five AXI4 channels and the five AXI4-Lite channels, the key
  port's ready, ``irq_err_o``, each ``irq_cq_o`` bit, and the stream ports' ``s_axis_tready``
  and ``m_axis_tvalid``, tied off in Secure-boot) must be known. The check prints every
  output it checked and fails on any unknown bit.

Measured (``make gl-xcheck``, ``make gl-smoke``) on the RTL of main at commit 5559a39 (the
shipped configurations' RTL of this landing; later commits change the inline option, which
Secure-boot does not build, the testbench and documents):

- Netlist: 378,028 cells (52,962 flops) and 16 RAM macros (12 x fakeregfile_128x64 for the
  context store and the node stack, 4 x fakeregfile_32x46 for the read reorder buffer), 50,729
  um2 without the macros; 49 minutes for the netlist and 3 for its Verilator view on a machine
  shared with the layout run, the length sweep and CI.
- ``make gl-smoke``: PASS, test_smoke on Secure-boot: two completions, two digests (SHA-256 and
  SHA3-256) checked against the model and OpenSSL, status OK. The Verilator build of the
  flattened netlist took 55 minutes at a load of 12 to 17 on 8 cores; the test runs in
  seconds.
- ``make gl-xcheck``: PASS. All 64 bits of ``m_axi_wdata`` are still unknown at the release
  (the netlist started from X); every one of the 16 control outputs is known from 32 to 96
  aclk cycles after the release. Icarus build and run about two minutes.
