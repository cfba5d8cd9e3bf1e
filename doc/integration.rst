Integration guide
=================

This page is for the SoC team that instantiates ``acg_top``.

Instantiation
-------------

``acg_top`` takes one parameter, ``Cfg`` of type ``acg_pkg::acg_cfg_t``. The package provides
``AcgCfgHandset`` (main) and ``AcgCfgWearable`` (smallest); ``AcgCfgDefault`` is the handset
unless ``ACG_CFG_WEARABLE`` is defined, which is how the file lists choose:

* ``rtl/acg_handset.f``: the handset configuration;
* ``rtl/acg_wearable.f``: the wearable configuration.

Both lists include the behavioural technology models of ``rtl/tech/behav``; a technology
port replaces that folder (RAMs, clock gate, synchronizer flop) and nothing else.

Clocks
------

.. list-table::
   :header-rows: 1

   * - clock
     - nominal
     - use
   * - ``rf_clk_i[p]``
     - 81.84 MHz (at most)
     - the RF front end's sample clock of port p; may be asynchronous to everything else and
       to the other ports
   * - ``clk_core_i``
     - 409.2 MHz; at least five times the ``rf_clk_i`` of every port that feeds a running band
     - all signal processing, registers, DMA ring engine
   * - ``clk_bus_i``
     - 400 MHz
     - AXI4-Lite and AXI4 interfaces

All three domains are mutually asynchronous. The synthesis constraints in ``syn/acg.sdc``
declare one clock per domain and constrain every crossing by the common cells' rules (see
`Synthesis`_).

Resets
------

Each domain has an active-low asynchronous reset input: ``rst_core_ni``, ``rst_bus_ni`` and
``rf_rst_ni[p]``. Each is synchronized inside (asynchronous assertion, deassertion after two
edges of its own clock). The resets may be asserted and released in any order. No reset
crosses into another domain: every clock-domain crossing is reset on each side by that side's
reset only, and a reset of one side empties the crossing through a clear handshake that the
other side sees as data, in its own clock (:doc:`common_cells`, "Reset scheme of the crossing
cells"), so no partial word crosses and no output of a domain changes between its clock edges.
The recommended sequence is: assert all, run all clocks, release ``rst_bus_ni`` and
``rst_core_ni``, then the port resets; wait 16 core cycles before the first register access.
A port reset while the core runs stops the band it feeds within a few core cycles, with the
stop event of cause ``BandStopPortReset`` (``BAND_STATUS[3]``, W1C) and the band's ``running``
bit falling; its FIFO empties; re-enable the band to restart it. The channels of a band that stops stop too
(``ChanOverrun``, overrun interrupt) and are restarted with START once the band runs again.

Test mode
  ``test_mode_i`` is the one test-mode pin of ``acg_top`` (static; 0 in functional mode). In
  test mode the reset synchronizers of the top pass their reset inputs straight through, every
  crossing cell (front end, register interface, DMA) and reset report bypasses its clear
  handshake (each side then reset directly by its own reset input), and the clock gates are
  open. Every flop's reset is then controlled from the reset pins.

A bus reset alone, also under register traffic, never hangs the register interface: the access
in flight loses its answer on the bus side, and every unit behind the register file answers the
access it holds (the DMA ring registers answer SLVERR while the rings are held in the reset).
A core reset alone leaves the AXI4 manager port finishing the bursts it had started.

Clock-domain crossings
----------------------

Every crossing is one of ``acg_sync``, ``acg_pulse_sync``, ``acg_cdc_bundle``,
``acg_fifo_async`` and ``acg_rst_sync``; :doc:`architecture` lists each crossing and
:doc:`common_cells` each cell's constraint. No other signal crosses a domain.

Interrupts
----------

``irq_error_o``, ``irq_ring_o``, ``irq_job_done_o`` and ``irq_lock_o`` are active-high levels
driven by core-clock flops. The interrupt controller must synchronize them. Each is the OR of
enabled status bits of ``IRQ_STATUS`` (:doc:`registers`) and stays high until software clears
the bits.

Time capture
------------

``time_capture_i`` is asynchronous. A rising edge is synchronized into each port's sample domain
and captures that port's sample counter. Pulses must be at least three periods of the slowest
running sample clock high and low.

AXI4 manager attributes
-----------------------

128-bit data, 40-bit addresses, INCR bursts of up to 16 beats that never cross a 4 KiB
boundary, full-width beats only (``AWSIZE = 4``), ``AWCACHE = 0b0011`` (normal non-cacheable
bufferable), ``AWPROT = ARPROT = 0b010`` (unprivileged, Non-secure, data), ``AWLOCK = 0``,
``AWQOS = 0``; W never waits for AWREADY (:doc:`units/dma`); IDs 0..2 write the epoch,
correlation-map and snapshot rings, ID 3 reads acquisition descriptors. The manager keeps
write ordering per ID only; a ring's write index is updated after the B responses of its
records, so software never sees an index ahead of the data.

AXI4-Lite subordinate
---------------------

A 1 MiB window, 32-bit data, one access at a time (the subordinate holds ``AWREADY``,
``WREADY`` and ``ARREADY`` low while an access is in flight). Unmapped addresses and partial
strobes return SLVERR.

Q-Channel
---------

``qreq_ni``, ``qaccept_no``, ``qdeny_o`` and ``qactive_o`` follow the Q-Channel of the *AMBA
Low Power Interface Specification*. ``qreq_ni`` may be asynchronous: it is synchronized into the
core clock (two stages). ``qaccept_no`` and ``qdeny_o`` are driven by core-clock flops with no
logic behind them, and ``qactive_o`` is the OR of a core-clock flop and a bus-clock flop
(:doc:`units/pwr`, "Wake and QACTIVE"), so the controller may synchronize them in its own clock.

The handshake, as states ``(QREQn, QACCEPTn, QDENY)``:

.. list-table::
   :header-rows: 1

   * - state
     - pins
     - who moves next, and how
   * - Q_RUN
     - 1, 1, 0
     - the controller may lower QREQn (Q_REQUEST)
   * - Q_REQUEST
     - 0, 1, 0
     - the device lowers QACCEPTn (Q_STOPPED) or raises QDENY (Q_DENIED), never both
   * - Q_STOPPED
     - 0, 0, 0
     - the block is quiescent; the controller may stop its clocks, then raises QREQn (Q_EXIT)
   * - Q_EXIT
     - 1, 0, 0
     - the device raises QACCEPTn (Q_RUN)
   * - Q_DENIED
     - 0, 1, 1
     - the controller raises QREQn (Q_CONTINUE)
   * - Q_CONTINUE
     - 1, 1, 1
     - the device lowers QDENY (Q_RUN)

Rules the controller must keep: QREQn falls only in Q_RUN and rises only in Q_STOPPED or
Q_DENIED (a request is never withdrawn before its answer); each level is held long enough for
the device's synchronizer (at least two core-clock periods); QREQn is held stable while the
core reset is asserted and for two core cycles after it: low, the device leaves reset in
Q_STOPPED (QACCEPTn low, taken from the pin during reset); high, in Q_RUN. The device
keeps its answer until QREQn rises and answers every change of QREQn about 3 core cycles later
(a request: after its drain, below). QACCEPTn low together with
QDENY high never occurs. QACTIVE is high whenever the block has work (see idle below); it is a
hint with no handshake of its own, which the controller may use to end Q_STOPPED or to defer a
request.

The block is idle when no band runs, no channel is starting or running (a channel with a slot
in flight or a queued grant is running), no lane computes or holds an epoch, the loop engine has
no epoch in its pipeline, record buffer or update queues and no register command running, the
results DMA has no record queued and no burst or read in flight on either clock, and the
register file has no work-starting write (below) waiting, executed in the last 8 core cycles,
or still running (a channel command, a memory-code transfer). A request is accepted once the
drain below has made the block idle, and denied when it cannot; the accept means the block
is idle and stays idle until Q_EXIT. While accepted (Q_STOPPED and Q_EXIT) the register file
refuses with SLVERR, changing nothing, the writes that would give a unit work: ``BAND_CTRL``
with enable set, every ``CHAN_CMD``, ``MCODE_DATA``, ``RING_CTRL`` with enable set and every
``LOOP_CMD`` (:doc:`registers`, "Quiesced"). Reads and other writes work as usual while the
clocks run. Such a refused write also raises QACTIVE in Q_STOPPED, and QACTIVE stays high
until the device leaves Q_STOPPED: the block asks the controller to exit; software that needs
the block again lets the controller leave Q_STOPPED and repeats the write.

Quiesce sequence (power control, :doc:`units/pwr`). On QREQn low the device denies at once when a
drain cannot complete (a ring stopped by an error, a running ring with no free slot while a record
is offered at its input; the reason in ``PWR_STATUS``); records already queued behind a full ring
wait for the host to free slots, within ``PWR_DRAIN_LIMIT``. Otherwise it drains: the register file
refuses the work-starting writes as while quiesced, the schedulers refuse START and handover
commands, the acquisition unit takes no new descriptor and finishes its job, every running channel
completes its open epoch and its lane parks at the boundary, the DMA flushes its partial bursts,
raises the threshold interrupt for what it exposed, and receives every write response. Then the
parked channels stop (``PWR_QSTOP``), the running bands stop with cause quiesce (``BAND_STATUS`` bit
4) and the device accepts. A drain that does not complete within ``PWR_DRAIN_LIMIT`` core cycles is
denied and the block resumes exactly as before. After Q_EXIT, software restarts the bands and then
the channels with new start values. An AXI4-Lite access while quiesced raises QACTIVE from a
bus-clock flop and waits in the register crossing while the core clock is stopped.

Synthesis
---------

``make synth CONFIG=<wearable|handset> [UNIT=<unit>]`` runs the stock OpenROAD flow on ASAP7
with ``syn/config.mk`` and ``syn/acg.sdc``: Yosys synthesis (slang front end, the flow's ABC
mapping with the core period as target, the flow's cell and area statistics), then
``syn/timing.tcl`` (OpenSTA: per-clock worst paths and a one-line summary). ``UNIT`` is
``acg_top`` (the whole design, the wearable's default), one unit, or ``all`` (the handset's
default, the same as ``make synth-units``): the handset is past the release flow's 40,000 cells
many times over, so it is synthesized unit by unit, one flow run per unit top, a repeated unit
once, at most two runs at a time (``SYNTH_PARALLEL``) of three cores each (``SYNTH_JOBS``).
Products of one run go to ``build/synth/<config>/<unit>/``; the figures below are in its
``reports/asap7/<design>/base/`` (``synth_stat.txt``: cells and area; ``acg_timing.rpt``:
timing; ``acg_summary.txt``: the summary line); ``make synth-units`` also collects the summary
lines in ``build/synth/<config>/summary.txt``.

Units (``make synth CONFIG=<config> UNIT=<unit>``)
  ``acg_frontend`` (``u_frontend``: every port's conditioner on its sample clock, the
  crossings, band control and writers), ``acg_sbuf`` (``gen_band[*].u_sbuf``), ``acg_sched``
  (``gen_lane[*].u_sched``, lane 0's instance), ``acg_lane`` (``gen_lane[*].u_lane``, with its
  code generator and channel state RAM), ``acg_loop`` (``u_loop``), ``acg_dma`` (``u_dma``),
  ``acg_regs`` (``u_regs``), ``acg_axil_sub`` (``u_axil_sub``), ``acg_qch`` (``u_qch``) and
  ``acg_acq`` (the acquisition engine, synthesized as three parts: below). A unit with type
  parameters is synthesized through a wrapper ``syn/wrap/acg_syn_<name>.sv``: the types of ``acg_top``
  (``syn/wrap/acg_syn_pkg.sv`` expands the same typedef macros for the configuration of the
  file list) passed to one instance with open ports; ``syn/acg_unit.tcl``, run by the flow
  after reading the sources, makes that instance's elaborated module the design top under the
  wrapper's name, so the netlist has the unit's own ports (structs as flat vectors) and the
  unit's parameters as ``acg_top`` sets them. ``acg_qch`` has no type parameters and is its own
  top. Within a unit the flow flattens; timing reports name every end point by its instance
  path, so figures by sub-block come from the same run. The glue logic of ``acg_top`` itself
  (the reset synchronizers, the idle AND, pin-to-struct assignments) is in no unit run.

Settings (``syn/config.mk``)
  Sources are the entries of ``rtl/acg_rtl.f`` with the RAM models of ``rtl/tech/behav``
  replaced by ``rtl/tech/asap7`` (below), plus the wrapper of a unit run; the wearable
  configuration adds ``-D ACG_CFG_WEARABLE``. Synthesis and setup timing use the slow corner
  (``CORNER = WC``); hold is also reported at the fast corner (``CORNERS = WC BC``). Units are
  picoseconds.

Constraints (``syn/acg.sdc``)
  One file for ``acg_top`` and every unit top. Clocks ``clk_core`` 2,443.8 ps (409.2 MHz),
  ``clk_bus`` 2,500.0 ps (400 MHz) and one ``clk_rf_<p>`` of 12,218.9 ps (81.84 MHz) per RF
  port, each created on the clock port that the design has (``clk_core_i``, or ``clk_i`` of the
  core-clock units; ``clk_bus_i``; ``rf_clk_i[p]``). Between every ordered pair of clocks a
  ``set_max_delay`` of the shorter of the two periods with clock latency ignored, and no hold
  check: this is the single-value form that :doc:`common_cells` (Constraints for synthesis)
  allows for every ``*_async`` net, and it also meets the gray-pointer rule (one period of the
  launching clock) for pointers launched by the faster clock. The clocks are deliberately not
  put in asynchronous clock groups, since that exception is a false path and would override
  the maximum delays. Every other port has an input or output delay of 30 % of the period of
  the clock that owns it: the AXI4-Lite and AXI4 pins (``acg_top``), the AXI4-Lite request and
  response (``acg_axil_sub``) and the AXI4 request and response (``acg_dma``) on ``clk_bus``;
  each RF port's valid and I/Q bits on its ``clk_rf_<p>``; every other port on ``clk_core``
  (at ``acg_top`` the interrupts and Q-Channel outputs). ``test_mode_i`` is held at 0
  (functional mode, ``set_case_analysis``), so each reset input reaches only the clear pins of
  its reset synchronizer and every crossing runs its clear handshake. The asynchronous inputs (``time_capture_i``, ``qreq_ni`` and, at
  ``acg_top``, the reset inputs) are false paths: each feeds a synchronizer's first flop and
  has no timing relation to any clock. A unit's reset inputs come from a reset synchronizer of
  the owning clock in ``acg_top`` and have the 30 % delay of that clock (``rst_bus_ni`` and each
  port's ``rf_rst_ni[p]`` on their clocks). These are the only timing exceptions.
  ``syn/timing.tcl`` lists every port without a delay (OpenSTA ``check_setup``); the summary
  line says ``io_delays all`` when there is none.

Synchronizers and clock gates (``rtl/tech/asap7/``)
  ``acg_tech_sync`` maps every synchronizer chain to ``DFFASRHQNx1_ASAP7_75t_R`` instances with
  no logic between the stages, ``acg_tech_clk_gate`` to the integrated clock-gate cell
  ``ICGx1_ASAP7_75t_R`` (``SE`` = ``test_en_i``). Both carry ``keep`` and ``dont_touch``
  attributes, which Yosys honours. OpenROAD does not read Verilog attributes: to keep placement
  and timing repair from resizing the synchronizer flops or buffering between them, the layout
  flow needs ``set_dont_touch [get_cells -hierarchical *gen_stage*.i_stage]`` after reading the
  netlist (not yet in ``syn/``; the per-landing synthesis does not place). The cells' port
  declarations sit beside the macros' and are black boxes in synthesis
  (``syn/config.mk``: ``ACG_STD_CELLS``). ``make synth CONFIG=wearable UNIT=acg_frontend``
  with the synchronizer mapping: 17,203 cells, 3,097 flops, worst setup slack +1,346.5 ps
  (``clk_core``) and +8,485.1 ps (``clk_rf_0``), no design-rule repair; a first run with
  string-valued attributes (``keep = "true"``) stopped in OpenROAD's ``link_design``, the
  attributes are now valueless. The clock-gate mapping has no instance in the design yet.

RAM mapping (``rtl/tech/asap7/``)
  The flow refuses arrays over 4,096 bits. ``acg_tech_ram_1p`` and ``acg_tech_ram_2p`` for
  ASAP7 keep the ports, latency and access rules of the behavioural models: a write lane of at
  most 4,096 bits stays a flop array; a larger lane of any size is tiled from platform macros
  (row tiles selected by the upper address bits, column tiles side by side).

  * One-port (``acg_ram_1p``): one set of macros per write lane, all of one kind among the
    platform's one-port macros ``fakeram_32x46``, ``fakeram7_64x21``, ``fakeram7_128x64``,
    ``fakeram_256x64`` and ``fakeram7_256x256`` (no write mask): the kind whose row tiles (of
    its word count, selected by the upper address bits) and column tiles (of its width, side by
    side) cover the lane with the smallest footprint by the macros' LEF sizes, of two equal
    footprints the fewer macros. Every one of these macros has the same Liberty area per bit
    (0.04199 um^2), so the choice mainly avoids unused rows: a 64-word lane on
    ``fakeram_256x64`` would leave three quarters of every macro unused. A read enables the
    addressed row tile of every lane; a masked write enables only the lanes whose mask bit is
    set, so each macro sees at most one access per cycle, which is the behavioural model's rule.
    With ``ReadHold = 1`` (the default) the read word is held until the next read by a copy
    taken in the cycle after the read (the macro output after a write is not defined); with
    ``ReadHold = 0`` the lane's output is the macros' own, defined until the lane's next write,
    and there is no copy. The behavioural model then inverts its read word at every write of
    the lane, so a caller that uses a read word after such a write fails in simulation (with
    ``ReadHold = 0`` set on the acquisition dump's non-coherent RAMs, whose read word is used
    after a write of the same RAM, ``acq_map_lfsr_w`` and ``acq_random_w`` failed; they pass
    with the hold).
  * One-read one-write (``acg_ram_2p``): ``fakeregfile_32x46`` (up to 32 words),
    ``fakeregfile_64x64`` (up to 64) or ``fakeregfile_128x64`` row tiles. The macros do not
    define a read and a write of one address in one cycle, so a write is held one cycle in a
    pending register and written from there, and a read of the pending address returns the
    pending word without reading the macro: the behavioural read-first rule is kept (old word
    in the cycle of the write, new word from the next cycle on) and the macro never sees that
    collision. Cost: two lane-wide registers per macro-mapped lane.
  * Two-clock one-read one-write (``acg_ram_2clk``, the storage of ``acg_fifo_async_ram``):
    every size, also below 4,096 bits, maps to ``fakeregfile_32x46`` (up to 32 words),
    ``fakeregfile_64x64`` (up to 64) or ``fakeregfile_128x64`` (up to 128) in column tiles, the
    write port on the write clock and the read port on the read clock (separate macro pins); no
    pending register and no held read word, as the asynchronous FIFO never reads an address
    near its write and takes the read word in the next cycle.

  The macros are black boxes in synthesis (port declarations in ``rtl/tech/asap7/``, Liberty
  views from the platform); the platform's Verilog models are not used. For simulating a
  netlist of the mapping, ``rtl/tech/asap7/sim/`` has behavioural models of the eight macros
  the mapping instantiates, under the platform's names and pins (:doc:`common_cells`, "ASAP7
  mapping"): one access per edge, the read word defined only in the cycle after the read as
  the Liberty times it, collisions and unknown controls reported; they compile in Icarus and
  have not yet been used on a netlist. The mapping was compared with the behavioural models in a Verilator
  simulation outside the repository (random reads and writes with frequent same-address
  collisions, 200,000 cycles per shape, macro models that return unknown on a collision; the
  shapes of the wearable RAMs and a two-lane 64 x 192): no mismatch; with the pending-word
  bypass removed the comparison fails. The one-port mapping with its macro kinds and
  ``ReadHold`` was compared the same way (macro models that return a random word after a
  write; 64 x 6,144 and two lanes of 32 x 100 with ``ReadHold = 0``, 512 x 512, 128 x 100 and
  256 x 64 with ``ReadHold = 1``, four lanes of 1,024 x 80 with either; 20,000 to 100,000
  cycles each, the read word compared in every cycle in which the model defines it): no
  mismatch; with the mapping's copy removed under a ``ReadHold = 1`` model the comparison
  fails.

  In the wearable configuration the RAMs over 4,096 bits, now macros, are:

  .. list-table::
     :header-rows: 1

     * - instance (under ``acg_top``)
       - words x bits
       - macros
     * - ``gen_band[0].u_sbuf.gen_bank[0..1].u_ram`` (1p, whole rows, no mask)
       - 256 x 192 each
       - 3 ``fakeram_256x64`` each (by the mapping's kind rule; 4 with the earlier write
         lanes)
     * - ``gen_lane[0].u_lane.u_codegen.u_mcode.u_bank_even``, ``u_bank_odd``
       - 256 x 32 each
       - 2 ``fakeregfile_128x64`` each
     * - ``u_dma.gen_ring[0].u_ring.u_queue.u_ram``
       - 64 x 128
       - 2 ``fakeregfile_64x64``
     * - ``u_dma.gen_ring[1..2].u_ring.u_queue.u_ram`` (map and snapshot queues)
       - 64 x 128 each
       - 2 ``fakeregfile_64x64`` each
     * - ``u_dma.u_axi_wr.u_buf.u_ram``
       - 32 x 129
       - 3 ``fakeregfile_32x46``
     * - ``u_dma.u_w_cdc.i_ram``, ``u_dma.u_r_cdc.i_ram`` (crossing storage, two clocks)
       - 16 x 129, 16 x 131
       - 3 ``fakeregfile_32x46`` each
     * - ``u_loop.u_out.u_payload_ram``
       - 16 x 578
       - 13 ``fakeregfile_32x46``

  One array over 4,096 bits is not a RAM: the front end's polyphase coefficient table
  (``acg_fe_coef_pkg::FirCoef`` read by ``acg_fe_fir`` with a run-time decimation code,
  8 x 1,600 bits), which synthesis turns into a ROM and then into logic. ``syn/config.mk``
  raises the flow's limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size for it.

Results, wearable (``make synth CONFIG=wearable``, the whole design)
  Measured before the per-unit flow, with products then in ``build/synth/wearable/`` (now
  ``build/synth/wearable/acg_top/``). Synthesis completed (Yosys check: 0 problems). 331,826
  cells, 55,659 um^2 including the macros (8 ``fakeram_256x64``, 16 ``fakeregfile_32x46``, 2
  ``fakeregfile_64x64``, 4 ``fakeregfile_128x64``); 58,168 flops, of which 24,692 in the loop
  engine and 10,475 in the channel state RAMs (arrays of at most 4,096 bits are flops by the
  mapping rule). Worst setup slack at the slow corner, data pins:

  .. list-table::
     :header-rows: 1

     * - path group
       - worst slack (ps)
       - worst path (start -> end), logic depth, arrival
     * - ``clk_core`` (2,443.8)
       - +631.2
       - ``u_dma.gen_ring[1].u_ring.u_regs.size_code_o[0]`` -> ``...u_regs.timer_q[28]``,
         41 cells, 1,776.6 ps
     * - ``clk_bus`` (2,500.0)
       - +708.0
       - ``m_axi_arready_i`` -> ``u_dma.u_axi_rd.addr_q[39]``, 18 cells, 1,757.8 ps
         (750 ps of it input delay)
     * - ``clk_rf_0`` (12,218.9)
       - +8,485.1
       - ``rf_valid_i`` -> ``u_frontend.gen_port[0].u_port.pin_i_q[1]`` (input delay
         3,665.7 ps); deepest internal path ``port_count_q`` 26 cells, 1,647.0 ps
     * - crossings (``set_max_delay``)
       - +938.9
       - ``u_dma.u_b_cdc.i_src.mem_q`` (bus) -> ``u_dma.gen_ring[2].u_ring.u_regs.wr_o[31]``
         (core), 28 cells, 1,471.0 ps of 2,443.8

  Worst ``clk_core`` setup slack by unit of the end point (ps): DMA ring registers +631.2,
  front end (core side) +662.8, lane write-back +675.1, lane slot control +690.2, lane
  multiply-accumulate +695.6, loop discriminators +701.8, loop filters +707.9, scheduler EDF
  +714.0, sample buffer +717.8, code generator +727.8, channel state RAM +937.6, register file
  +1,323.7 (every unit: ``acg_timing.rpt``). No setup path fails, so no path needs a pipeline
  stage at this stage. Worst hold slack: +48.3 ps (slow corner), -1.6 ps (fast corner, ideal
  clocks: pending-word registers to the ``fakeregfile_32x46`` data pins, 0 cells between),
  which is left to the hold repair after clock-tree synthesis. The ten worst paths of each
  group are in ``acg_timing.rpt``.
  Synthesis took 25 minutes, the timing report 6 minutes, on a shared machine.

Results DMA (``make synth CONFIG=<wearable|handset> UNIT=acg_dma``)
  After the map and snapshot queues and the W and R crossing storage moved to RAM macros, the
  burst trackers grew to 24 entries per ring and the enable's end check was registered: 62,618
  cells, 10,811.2 um^2 of which 2,117.7 in macros (9 ``fakeregfile_32x46``, 6
  ``fakeregfile_64x64``), 11,013 flops; worst setup slack at the slow corner ``clk_core``
  +653.5 ps (``reg_req_i`` -> ``u_regs.rd_diff_q``, the RING_RD check's subtract behind the
  port's input delay; +497.2 ps after the flow's design-rule repair, ``map_valid_i`` ->
  ``gen_ring[1].u_ring.u_regs.dropped_q``), ``clk_bus`` +1,260.8 ps, crossings +1,127.8 ps.
  The same run on the RTL before these changes: 107,324 cells, 15,442.8 um^2 (705.9 in
  macros), 19,380 flops, ``clk_core`` +1,077.1 ps. Handset, same sources: 64,155 cells,
  11,042.2 um^2 (2,117.7 in macros), 11,316 flops, ``clk_core`` +600.5 ps (``snap_valid_i`` ->
  ``gen_ring[2].u_ring.u_regs.kept_q``, the kept-record count behind the port's input delay;
  +591.4 ps after repair), ``clk_bus`` +1,245.9 ps, crossings +1,236.4 ps, against 109,133
  cells, 19,675 flops and +1,083.1 ps in the table below. Not placed or routed.

Results, correlator lane (``make synth CONFIG=wearable UNIT=acg_lane``)
  On the RTL of commit ``244c11f`` (pre-integration over windows of 16 samples and one complex
  mixer shared by the four fingers, :doc:`units/lane`): 96,799 cells, 14,712.0 um^2 of which
  1,100.8 um^2 are macros (the memory codes), 16,576 flops; worst setup slack at the slow corner
  ``clk_core`` +401.9 ps (``ram_cmd_i`` -> the START's LFSR seek, ``u_chanram.u_seek``, 31
  cells; by block: ``u_mac`` +628.3, ``u_wb`` +796.9, ``u_mix`` +804.2, ``u_slot.u_carrier``
  +819.3, ``u_slot`` +827.7, ``u_codegen.u_nco`` +838.3), worst hold slack +55.4 ps (slow
  corner) and +1.8 ps (fast corner); no design-rule violation as synthesized; 14.2 minutes on a
  loaded machine. The same RTL but for the split of ``acg_lane_apply`` and the named widths
  (commit ``00a603e``) gave 96,584 cells, 14,687.9 um^2, 16,576 flops, +424.8 ps. Before, on the
  RTL of commit ``68ba7af`` (a mixer per finger and sub-group of four samples): 101,433 cells,
  15,324.5 um^2 (1,100.8 in macros), 16,877 flops, +615.4 ps (``loop_upd_i`` ->
  ``loop_upd_stored_o``; the seek path +627.4), 5.8 minutes. The unit stays above the release
  flow's 40,000-cell limit: most of its flops are the channel contexts and accumulators, which
  the mapping rule keeps in flops (:doc:`known_issues`). The handset lane was not synthesized.

Results, lock unit (``make synth CONFIG=wearable UNIT=acg_lock``)
  On the RTL of commit ``0bcf41d`` (per-channel state in one-port RAMs, :doc:`units/lock`,
  "Microarchitecture"): 24,314 cells, 5,809.2 um^2 of which 2,977.6 in 45 macros (28
  ``fakeram_32x46``, 16 ``fakeram7_64x21``, 1 ``fakeram7_128x64``), 1,290 flops; worst setup
  slack at the slow corner ``clk_core`` +501.9 ps (the FRONT RAM's read word through the filter,
  the counters and the pessimistic lock into the flags, 37 cells; +313.5 ps after the flow's
  design-rule repair, the CS RAM's read word through the ``E - Es`` difference, 48 cells),
  worst hold slack +47.8 ps (slow corner) and -1.9 ps (fast corner, ideal
  clocks: ``W'`` to the FRONT macro's data pins, 0 cells, left to the hold repair after
  clock-tree synthesis); every port has a delay. Synthesis and timing took 4.8 minutes on a
  shared machine. The state RAMs of this configuration are given unused words
  (``acg_lock_pkg::state_words``) so that each has more than 4,096 bits and maps to macros; the
  unit's share of the 40,000-cell and 6,000-flop target with the loop engine is about 12,000
  cells and 1,500 flops (:doc:`known_issues`). Before, on the RTL of commit ``229d1b5`` (the
  first RTL with its pipeline fixes, one RAM per state group, most of them flop arrays): 53,168
  cells, 9,241.7 um^2 (1,904.3 in 17 macros), 8,399 flops, +742.3 ps; the first RTL (commit
  ``90adf24``) gave 53,036 cells and 8,412 flops. The handset configuration of the unit was not
  synthesized.

Results, handset (``make synth CONFIG=handset``, unit by unit)
  Run on 2026-12-19 with ``make synth CONFIG=handset`` (every unit; one unit:
  ``make synth CONFIG=handset UNIT=<unit>``), on the sources of commit ``e40b8fe`` with this
  flow; the acquisition engine did not exist at that commit and is reported apart below. Every
  unit's synthesis completed (Yosys check: 0 problems) and every port of every unit has a delay
  (``io_delays all``). Slow corner, data pins, worst setup slack in ps per clock of the unit
  (``clk_core`` 2,443.8, ``clk_bus`` 2,500.0, ``clk_rf_<p>`` 12,218.9; "crossings": the
  ``set_max_delay`` group; "none": the unit has no such clock or path). Area includes the RAM
  macros, whose part is given in brackets; flops are the platform's ``DFF*`` cells (RAM arrays
  of at most 4,096 bits among them, by the mapping rule).

  .. list-table::
     :header-rows: 1

     * - unit (instance under ``acg_top``)
       - cells
       - area (um^2)
       - flops
       - ``clk_core``
       - ``clk_bus``
       - ``clk_rf_<p>``
       - crossings
       - Yosys, timing (min)
     * - ``acg_frontend`` (``u_frontend``)
       - 117,982
       - 16,807
       - 22,466
       - +966.8
       - none
       - +8,465.2
       - +1,680.7
       - 7.4, 4.1
     * - ``acg_sbuf`` (``gen_band[*].u_sbuf``)
       - 63,770
       - 51,725 (44,030)
       - 7,473
       - -445.6 (+975.4 after repair)
       - none
       - none
       - none
       - 7.2, 2.8
     * - ``acg_sched`` (``gen_lane[*].u_sched``)
       - 108,104
       - 14,065
       - 11,835
       - +792.5
       - none
       - none
       - none
       - 19.4, 1.5
     * - ``acg_lane`` (``gen_lane[*].u_lane``)
       - 151,459
       - 29,999 (10,365)
       - 13,858
       - +495.2
       - none
       - none
       - none
       - 14.4, 7.4
     * - ``acg_loop`` (``u_loop``)
       - 147,602
       - 25,045 (3,767)
       - 25,761
       - +222.8
       - none
       - none
       - none
       - 9.7, 3.6
     * - ``acg_dma`` (``u_dma``)
       - 109,133
       - 15,680 (706)
       - 19,675
       - +1,083.1
       - +1,261.1
       - none
       - +1,313.7
       - 6.5, 1.9
     * - ``acg_regs`` (``u_regs``)
       - 30,215
       - 3,981
       - 4,448
       - +915.6
       - none
       - none
       - none
       - 4.3, 1.7
     * - ``acg_axil_sub`` (``u_axil_sub``)
       - 1,299
       - 225
       - 392
       - +1,517.8
       - +853.4
       - none
       - +2,256.9
       - 0.2, 0.4
     * - ``acg_qch`` (``u_qch``)
       - 22
       - 3.5
       - 6
       - +1,565.0
       - none
       - none
       - none
       - 0.1, 0.3

  ``acg_top`` as a whole holds the units once each except the band buffer, scheduler and lane,
  which it holds twice; summed that way the units give 1,052,919 cells, 253,320 um^2 and 139,080
  flops (the top's own glue logic, reset synchronizers and idle detection, is not in any unit
  run).

  Worst path of each unit (start -> end, cells between, from ``acg_timing.rpt``):

  * ``acg_frontend``: ``clk_core`` ``band_ctrl_i[2]`` -> ``u_ctrl.want_cfg_q[73]``, 18 cells;
    ``clk_rf_<p>`` ``rf_valid_i[p]`` -> ``gen_port[p].u_port.pin_i_q[0]``, 2 cells after the
    3,665.7 ps input delay (every port alike; the deepest internal sample-clock end points, the
    histograms and the filter, +10,780 ps or more); crossings ``fe_clr_i[2]`` -> the first flop
    of ``gen_port[0].u_port.u_hist_hold_sync``, 0 cells.
  * ``acg_sbuf``: ``wr_fire_q`` -> ``gen_bank[0].u_ram`` macro ``addr_in[6]``, 11 cells
    (below); after the buffering, ``band_run_i`` -> ``lo_idx_q[46]``, 15 cells.
  * ``acg_sched``: ``slot_grant_ready_i`` -> ``gen_chan_gate[52].late_count_q[30]``, 16 cells.
  * ``acg_lane``: ``ram_cmd_i[149]`` -> ``u_chanram.u_seek.count_a_o[9]`` (the LFSR seek of a
    START), 29 cells; by sub-block: slot control +688.8, code NCO +702.8, memory codes +721.1,
    write-back +739.8, multiply-accumulate +859.2, channel context RAM +912.4.
  * ``acg_loop``: ``epoch_i[831]`` -> ``epoch_ready_o[1]`` (input to output through the lane
    arbitration, both ends with the 30 % delay), 19 cells; the worst register end point,
    ``u_issue.inflight_q``, +698.6.
  * ``acg_dma``: ``clk_core`` ``epoch_valid_i`` -> ``gen_ring[0].u_ring.u_regs.dropped_q[26]``,
    10 cells; ``clk_bus`` ``axi_rsp_i[140]`` -> ``u_axi_wr.committed_q[5]``, 12 cells; crossings
    ``u_b_cdc.i_src.mem_q`` -> ``gen_ring[0].u_ring.u_regs.wr_o[31]``, 19 cells.
  * ``acg_regs``: ``quiesced_i`` -> ``idle_o`` (input to output), 2 cells.
  * ``acg_axil_sub``: ``clk_core`` ``reg_rsp_valid_i`` -> ``core_rsp_q[23]``, 4 cells;
    ``clk_bus`` ``axil_req_i[63]`` -> ``axil_rsp_o[39]`` (input to output), 5 cells; crossings
    ``u_req_cdc.data_async[3]`` -> ``u_req_cdc.dst_data_o[3]``, 2 cells.
  * ``acg_qch``: ``state_q[1]`` -> ``quiesced_o``, 1 cell.

  One path fails as synthesized: in the band sample buffer, ``wr_fire_q`` (the writer's
  cycle) -> the address pins of the bank RAM macros, -445.6 ps (arrival 2,839.4 ps). Of the
  arrival, 2,098 ps are two gates that drive nets synthesis leaves unbuffered: a select derived
  from ``wr_fire_q`` with 40 loads (164 fF) and the bank address that reaches the 32
  ``fakeram_256x64`` macros of a bank (160 fF), each with a transition near 2,270 ps against the
  library's 320 ps limit. ABC
  maps for a fixed small load and does not see the macro pins' load. After
  ``repair_design -pre_placement`` (the flow's electrical repair, buffering by gain, run by
  ``syn/timing.tcl`` on every unit with a max-transition or max-capacitance violation; no
  timing repair) the unit has no design-rule violation and its worst slack is +975.4 ps.
  This is not a logic-depth problem, so no pipeline stage was added: a register on the bank
  address would add a cycle to every read and write of the buffer. Units with design-rule
  violations as synthesized (max transition and capacitance) and their worst ``clk_core``
  slack after that repair: ``acg_frontend`` 3,744, +902.0; ``acg_sbuf`` 288, +975.4;
  ``acg_lane`` 31, +480.0; ``acg_loop`` 64, +110.4 (the input-to-output path above);
  ``acg_dma`` 2,220, +1,047.8 (``clk_bus`` +1,234.6); ``acg_axil_sub`` 68, +1,478.6
  (``clk_bus`` +840.6); ``acg_sched``, ``acg_regs`` and ``acg_qch`` have none. Each repaired
  unit has no design-rule violation left.
  No other path fails, so no RTL was changed for timing.

Acquisition engine, handset (``make synth CONFIG=handset UNIT=acg_acq``)
  Run on 2026-12-19 on commit ``2c43503``: 29.9 minutes from start to summary on the shared
  machine (load average 20 to 35 on its eight cores), three runs at a time of one core each
  (``SYNTH_PARALLEL=3 SYNTH_JOBS=1``; the defaults, two at a time of three cores, run the same
  steps). The unit is synthesized as three parts, each a flow run of its own with the same
  sources, ``syn/config.mk`` and ``syn/acg.sdc`` (``ACG_PARTS_acg_acq`` of ``syn/config.mk``,
  ``syn/acg_unit.tcl``): the front end (``front``, instance ``u_front``: input stage, code load
  and code RAM, replica generators, group-correlator core), the integrator (``back``,
  ``u_back``: mixer bank, coherent RAMs and accumulation, dump, non-coherent RAMs, peak list,
  map records) and the rest of the unit (``rest``: register window, job queue, DMA read
  arbiter, job sequencer and contexts, handover, record merge), which is the unit's own module
  with the two instances removed and their ports made ports of the top (Yosys ``expose
  -evert``, named ``u_front__<port>`` and ``u_back__<port>``, with the SDC's 30 % core-clock
  delays). Every cell of the unit is in exactly one part. ``syn/acg_parts.tcl`` sums the parts
  into the unit's summary line and its figure of merit
  (``build/synth/handset/acg_acq/acg_summary.txt``; each part's reports in
  ``build/synth/handset/acg_acq/<part>/reports/``). The unit maps with the flow's ABC area
  script (``ABC_AREA = 1`` for ``acg_acq``): with the speed script, on commit ``6de3deb``, the
  integrator's mapping had not finished after 65 minutes, and the front end came out larger
  (16,930.6 um^2) with less slack (+197.1 ps). Yosys check: 0 problems in every part; every port
  of every part has a delay (``io_delays all``).

  .. list-table::
     :header-rows: 1

     * - part
       - cells
       - area (um^2), macros in brackets
       - flops
       - ``clk_core`` slack as synthesized (ps)
       - after pre-placement buffering (ps)
       - Yosys, whole run (min)
     * - ``front``
       - 119,181
       - 16,646.7 (1,375.9)
       - 9,683
       - +544.9
       - (no violation)
       - 17.8, 21.2
     * - ``back``
       - 284,833
       - 116,968.7 (88,156.9)
       - 7,579
       - -15,338.7
       - +689.0
       - 24.4, 29.9
     * - ``rest``
       - 68,294
       - 9,364.5
       - 11,572
       - +721.0
       - (no violation)
       - 8.7, 12.2
     * - unit
       - 472,308
       - 142,979.9 (89,532.8)
       - 28,834
       - -15,338.7
       - +544.9
       - 29.9 in all

  The unit has no other clock than ``clk_core`` and no crossing. The figure of merit printed by
  the run is ``FIGURE acq_ge_per_bin 99.76 GE target <21`` (37.29 without the macros): the
  target is missed (:doc:`known_issues`). Worst paths (start -> end, cells between):

  * ``front``: ``u_replica.gen_group[0].wk_q[0]`` -> ``run_wrap_p_o[30]`` (the wrap phase's
    fraction sum to the port, with its 30 % output delay), 29 cells, arrival 1,165.8 ps; by
    sub-block the code load +659.6, the input stage +766.4, the replica +1,008.0, the
    group-correlator core +1,163.2.
  * ``back``: as synthesized, the accumulation's address register in ``u_coh`` -> the address
    pins of the 293 macros of a coherent bank, 16 cells, arrival 17,732.5 ps: the address nets
    reach 293 x 6 macro pins unbuffered (92 max-transition and 32 max-capacitance violations in
    the part). ``repair_design -pre_placement`` leaves none, and the worst path is then
    ``u_peaks.list_q[383]`` -> ``res_valid_o``, 27 cells, +689.0 ps. Other end points as
    synthesized: mixer +886.3, dump +1,329.7, peak list +1,395.6, map records +1,561.1.
  * ``rest``: ``u_front__dma_rd_req_valid_o`` -> ``dma_rd_req_o[17]`` (input to output through
    the DMA read arbiter, both with the 30 % delay), 7 cells; the sequencer +1,026.7, the
    register window +1,050.5.

  Worst hold slack before the clock tree: +67.6 ps (slow corner), +7.5 ps (fast corner). No
  path fails at 409.2 MHz once the macro nets are buffered, so no pipeline stage was added for
  timing; the failing paths as synthesized are fanout to the macros, which a register would not
  shorten (the band buffer's case above). A path from one part into another is timed in each
  part only up to the port, against the 30 % delay.

  Memories (``back``, ``front``): the four coherent banks of 64 x 6,144 bits each take 293
  ``fakeram7_64x21`` (1,172 macros, 66,141.8 um^2 by Liberty, 72,326.5 um^2 by LEF), the two
  non-coherent RAMs of 512 x 512 bits four ``fakeram7_256x256`` each (22,015.1 um^2, LEF
  22,344.0), the two code-RAM buffers of 256 x 64 bits one ``fakeram_256x64`` each (1,375.9,
  LEF 1,404.5). The handset's integration memory is 256 KiB, 2,097,152 bits, and every one-port
  fakeram of the platform has 0.04199 um^2 per bit in its Liberty view (``fakeram_256x64``:
  687.971 um^2 for 16,384 bits; its LEF, 16.72 x 42.0 um, 0.04286 um^2 per bit), so that memory
  alone is 88,060 um^2 (89,887 by LEF), 1.007 million NAND2 areas, 61.4 gate equivalents per
  bin (62.7 by LEF) over the 16,384 bins, three times the target of 21 before any logic. The
  logic, 53,447.1 um^2 or 37.29 per bin, is the front end's 15,270.8 um^2 (10.65 per bin), the
  integrator's 28,811.8 (20.10) and the rest's 9,364.5 (6.53). Flops by instance: front end,
  group-correlator core 4,427 (code holding registers 2,048, data and code shift registers
  1,024, chunk sums and Z), replica generators 2,831, dwell store 1,012, code load 897, input
  stage 504; integrator, dump 4,542 (its stages and the non-coherent RAMs' held read words,
  1,024), peak list and floor tree 1,526, accumulation 1,247, map records 264; rest, sequencer
  with its job contexts 6,011, queue 2,928, handover 1,221, register window 1,126.

  Earlier runs of the same make target: on commit ``9b572aa`` (the rotation still formed as two
  shifted terms per value and summed with the old value in a five-operand sum) 545,615 cells,
  150,034.8 um^2, 28,834 flops, 104.68 gate equivalents per bin (42.21 without the macros),
  +544.9 ps after buffering, 40.6 minutes. Before the RAM mapping chose the macro kind by
  footprint, the coherent banks took 96 ``fakeram_256x64`` each with three quarters of their
  rows unused: 418 macros, 287,572 um^2, 200.6 gate equivalents per bin from the macros alone;
  the integrator also kept a copy of every coherent read word (24,576 flops, the one-port
  wrapper's held read words) and the read and write words of the accumulation in registers
  (12,288 flops). With that design the unit, run whole and flat (commit ``bd7d435``), never
  completed here: Yosys reached ABC mapping with 486,120 generic gates after 33 minutes and the
  mapping was stopped after another 26; a hierarchical run (``SYNTH_HIERARCHICAL=1``) did not
  finish either.

Tracking-loop engine (``make synth CONFIG=<config> UNIT=acg_loop``)
  Wearable, run on commit ``3a9c1bf`` (and on ``9561e36``, before the exact coefficient shifts,
  with the same figures; the wearable's record buffer has 8 entries either way): 75,964 cells, 12,183.8 um^2 of which 1,977.9 um^2 are 24
  ``fakeregfile_32x46`` macros (7 for the context RAM of 32 x 295 bits, 17 for the record
  buffer of 8 entries), 10,073 flops; worst setup slack at the core clock +101.5 ps (+0.8 ps
  after the pre-placement buffering), 16.1 minutes. Handset, on ``9561e36`` (record buffer of 8
  entries then; the current one entry per channel is not yet synthesized): 98,714 cells, 20,491.0 um^2 of which 7,316.8 um^2 are macros, 13,473 flops;
  worst setup slack +36.5 ps (-15.2 ps after the pre-placement buffering, on the epoch's
  sample count formed in the decision cycle), 87.5 minutes. The wearable's flops are the
  schedule's working registers (front, filter stages and their two-bank values), the
  coefficient sets (4 x 222 bits), the staging and read-back registers, the update queue, the
  one-record output register (a whole ``epoch_rec_in_t``), the field RAM of 8 x 49 bits and
  the two-port wrappers' pending write word and held read word of each macro RAM. With the
  lock unit's wearable figure (53,036 cells, 8,412 flops) the two units are far above their
  common target of 40,000 cells and 6,000 flops (:doc:`known_issues`). An earlier run of the
  same engine (commit ``a373844``, the residual words formed from the input in the accept
  cycle) missed the clock by -180.6 ps on the path from the epoch input to the record buffer;
  the intake now registers the epoch's fields first.

Acquisition engine, wearable (``make synth CONFIG=wearable UNIT=acg_acq``)
  Run on 2026-12-19 on commit ``9b0a051``, the same three parts as the handset: 3.1 minutes.
  197,749 cells, 29,042.7 um^2 of which 2,966.9 um^2 are RAM macros (48 ``fakeram_32x46``: 9
  for each coherent bank of 32 x 384 bits, 6 for each non-coherent RAM of 32 x 256), 27,821
  flops; front end 81,332 cells, 11,270.0 um^2, 12,742 flops, +597.6 ps; integrator 50,462
  cells, 8,779.3 um^2, 4,100 flops, +984.4 ps (+922.2 ps after the pre-placement buffering of
  its 76 max-transition violations); rest 65,955 cells, 8,993.4 um^2, 10,979 flops, +729.6 ps.
  Worst path of the unit: ``u_replica.gen_group[0].wk_q[0]`` -> ``run_wrap_p_o[30]``, 29 cells,
  as on the handset. The figure of merit printed by the run is ``FIGURE acq_ge_per_bin 648.42 GE
  target <21`` (582.18 without the macros): the wearable has 512 search bins, so the unit's
  fixed parts (job queue and contexts, the code RAMs of 2 x 4,096 bits kept as flops by the
  mapping rule, replica generators, input stage, register window) dominate. An earlier run on
  commit ``454d68a`` (the first RAM mapping, held read words, the earlier integrator and
  control, one flat run with the speed script) gave 169,076 cells, 45,374.1 um^2 of which
  22,015.1 um^2 were macros, 26,499 flops, +382.7 ps, 1,013.05 gate equivalents per bin (521.53
  without the macros), 41.5 minutes: the macros shrank from 22,015.1 to 2,966.9 um^2, while the
  logic grew with the control's later changes.

Limits of these figures
  Before placement there are no wire loads and no clock tree, and the reset nets are not
  buffered: recovery and removal checks are switched off in ``syn/timing.tcl`` (they would
  report the unbuffered reset fanout), so resets are not timed, and the slack margins above
  will shrink with wire delay. The unit tops' ports carry the 30 % delays of the SDC rather than
  the real timing of the neighbouring unit; a path through ``acg_top``'s glue between two
  units is in neither run. The times are wall-clock times on a machine shared with other
  builds (load average 20 to 35 during these runs). Not run: synthesis of the handset
  ``acg_top`` as a whole, placement, routing and sign-off (``make pnr``).
