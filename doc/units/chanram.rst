Channel state RAM (``acg_chanram``)
===================================

One channel state RAM per correlator lane holds everything the lane keeps for its channels
between slots: the configuration written by START, the host shadow, the loop shadow, the
channel context and the finger accumulators, plus three flags and the 4-bit run generation per
channel in flops. It is
instantiated inside ``acg_lane`` (:doc:`lane`) and serves three clients: the lane (slot load,
context store, accumulator read and write), the scheduler (command port) and the tracking-loop
engine (loop-update port). Channel ``c`` of the lane is stored at local address
``k = c / num_lanes``; ``NCL = num_channels / num_lanes`` words per RAM (handset 64, wearable 8).

Files: ``rtl/chanram/acg_chanram.sv``; it uses ``acg_codegen_seek`` of the code generator
(:doc:`codegen`) for the LFSR state of a start chip, and ``acg_ram_2p`` of the common cells
(:doc:`../common_cells`) for every RAM.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``Cfg``
     - ``acg_pkg::acg_cfg_t``; uses ``num_channels``, ``num_lanes``, ``num_fingers``
   * - ``chan_ram_cmd_t``, ``chan_rdback_t``, ``loop_upd_t``
     - types from ``ACG_TYPEDEF_CORE(Cfg)``

Ports
-----

All ports are in the core clock domain.

.. code-block:: text

   clk_i, rst_ni                              core clock, asynchronous reset (active low)

   -- command port (scheduler), valid/ready
   cmd_valid_i, cmd_ready_o, cmd_i : chan_ram_cmd_t
   rdback_valid_o, rdback_o : chan_rdback_t   one-cycle answer to ChanRamRead

   -- loop-update port (loop engine), valid/ready
   loop_upd_valid_i, loop_upd_ready_o, loop_upd_i : loop_upd_t   ready is always 1
   loop_upd_stored_o                          the update is stored (current generation),
                                              combinational; acg_lane's loop_upd_stored_o

   -- slot load (lane)
   ld_req_i, ld_chan_i                        read every entry of a local channel
   ld_cfg_o, ld_ctx_o, ld_host_o              configuration, context, host shadow (+1 cycle)
   ld_host_pending_o                          the host shadow applies at this load
   ld_host_prev_o                             a host shadow applied at the previous boundary
   ld_loop_o, ld_loop_valid_o                 loop-shadow entry of the epoch being opened
   ld_epoch_open_o                            the loaded slot opens an epoch

   -- context store (lane)
   st_req_i, st_chan_i, st_ctx_i : lane_ctx_t, st_epoch_open_i

   -- accumulators (lane)
   acc_rd_req_i, acc_rd_chan_i, acc_rd_data_o (+1 cycle)
   acc_wr_req_i, acc_wr_chan_i, acc_wr_data_i

Memories
--------

Every memory is a 1R1W ``acg_ram_2p`` of ``NCL`` words (read-first: a read and a write of one
address in one cycle return the old word), except the flags, which are flops.

.. list-table::
   :header-rows: 1

   * - memory
     - word
     - written by
     - read by
   * - configuration
     - ``chan_cfg_t``, 245 bits
     - START
     - slot load
   * - context
     - ``acg_lane_pkg::lane_ctx_t``, 396 bits (layout in :doc:`lane`; the run generation of
       the START in its top four bits)
     - START (initial context), context store
     - slot load, READ
   * - host shadow
     - ``chan_shadow_t``, 69 bits
     - START, SHADOW
     - slot load
   * - loop shadow
     - two ``loop_shadow_t`` entries of 96 bits (target epoch, code rate, carrier rate),
       written separately through the write mask
     - loop update (entry = parity of the target epoch)
     - slot load (entry = parity of the loaded context's epoch index)
   * - accumulators
     - ``{overflow, Q[NF-1:0], I[NF-1:0]}``, ``2*32*NF + 1`` bits (handset 513, wearable 257)
     - context store of a slot that continues its epoch
     - stage P of the first group of a slot that continues an epoch
   * - flags (flops)
     - per channel ``epoch_open``, ``host_pending``, ``loop_valid[2]``, ``host_prev``
     - see below
     - slot load
   * - run generation (flops)
     - per channel ``gen``, 4 bits (``chan_gen_t``), reset 0
     - START (+1)
     - loop update (the comparison), START (the new value into the initial context)

Two loop-shadow entries are needed because the timing contract lets the update computed from
epoch ``e + 1`` (target boundary ``e + 3``) arrive before the lane has opened epoch ``e + 2``
with the update from epoch ``e``: the scheduler may hold the channel while other channels run.
Entry ``e mod 2`` then still holds the update for ``e + 2``. An entry applies only when its
target epoch equals the epoch index being opened, so a late update (one that arrives after the
lane opened its target epoch without it) is never applied at another boundary.

Loop shadow
   The entry keeps the whole 32-bit target epoch. An entry stays valid from its update until
   the channel's next START and applies at the one boundary whose epoch index equals its
   target. Fewer target bits with a clear at every boundary of the entry's parity would not
   do: an update of the current run may be stored before the boundary two epochs ahead of its
   target is opened (at a restart, ``lane_stale_update``) and must still apply.

Operations
----------

ChanRamStart
   The command first runs ``acg_codegen_seek``: both LFSRs are stepped from their initial
   states to the start chip, eight chips per cycle (register A reloading after every
   ``lfsr_a_short`` chips), which takes at most ``1 + ceil(code_chip / 8)`` cycles plus one per
   register-A reload (about 2,050 cycles for the longest code, far below the handover target of
   one epoch). A memory code needs no search. The command is then completed in the first cycle
   in which the lane does not store a context (the lane has priority on the context write
   port): the configuration, the host shadow and the initial context are written in that
   cycle and ``cmd_ready_o`` rises in it, so a channel is complete when its command is done.
   The initial context holds the start values, the NCO words, profile and tap spacing of the
   START shadow, zero carrier cycles, epoch index 0, an empty delay line (replica bit 0 for
   every sample before the start), ``epoch_start = start_idx``, the flag ``partial`` unless
   the start is itself a boundary (code chip, fraction and period index all zero), and the
   channel's new run generation ``gen + 1`` (modulo 16), which the channel's ``gen`` takes in
   the same cycle. The channel's ``epoch_open`` is set, ``host_pending`` and both
   ``loop_valid`` bits are cleared.
ChanRamShadow
   Writes the host shadow and sets ``host_pending``; the handshake is immediate.
ChanRamRead
   Reads the context in a cycle without a slot load (the load has priority on the context read
   port); ``rdback_valid_o`` pulses in the next cycle with the context summary.
Loop update
   Always accepted (``loop_upd_ready_o`` = 1). Stored only when its ``gen`` equals the
   channel's current ``gen`` and no START of the channel completes in the same cycle: then it
   writes entry ``target_epoch mod 2`` of the channel, sets its ``loop_valid`` bit and raises
   ``loop_upd_stored_o`` in that cycle. Otherwise it is dropped: nothing is written, no flag
   moves, ``loop_upd_stored_o`` stays low (see "Run generation").
Slot load
   ``ld_req_i`` reads the configuration, context, host shadow and both loop entries of the
   channel; the data is on ``ld_*`` in the next cycle. In the ``ld_req_i`` cycle the flags are
   sampled: ``ld_epoch_open_o`` is ``epoch_open``, ``ld_host_pending_o`` is
   ``epoch_open and host_pending``, ``ld_loop_valid_o`` the ``loop_valid`` bit of the entry of
   the loaded epoch index, ``ld_host_prev_o`` is ``host_prev``. When the load opens an epoch,
   ``epoch_open`` and ``host_pending`` are cleared in the same cycle and ``host_prev`` takes the
   value of ``ld_host_pending_o`` (a host commit applies at this boundary); START clears
   ``host_prev``. The lane applies no loop update at a boundary whose load has
   ``ld_host_prev_o`` set and does not mark it late: that update was computed from the epoch
   before the commit (:doc:`loop`, "Stale updates").
Context store
   Writes the context; ``st_epoch_open_i`` (the slot closed its epoch) sets ``epoch_open``.
Accumulators
   Read by the lane in stage P of a slot's first group that continues an epoch (the data are
   registered at the end of stage M, so the RAM access is off the accumulation loop), written
   at the slot's write-back.

Run generation
--------------

The generation of :doc:`../architecture` ("Run generation") is kept here, where the loop
updates are stored, because the check has to be made in the cycle an update arrives: 4 flops
per channel beside the existing flags, reset to 0, incremented (modulo 16) by every
``ChanRamStart`` that completes, that is by every START or handover START the scheduler
accepts with a legal configuration. A START refused by the scheduler, or ending in
``ChanCfgError``, sends no ``ChanRamStart`` and leaves the generation unchanged. The new value
goes into the initial context; the lane keeps it in the context through every store, copies it
into every ``epoch_out_t`` of the run, and the loop engine copies it into the update computed
from that epoch.

An update whose generation is not the channel's current one was computed from an epoch of an
earlier run (it was still in the loop engine when the channel was stopped and started again,
possibly by another owner after a handover); it is dropped, so it can neither overwrite an
entry of the current run nor be applied at a boundary of it. An update arriving in the cycle of
its channel's START is dropped too (the START clears the loop shadow in that cycle). Dropped
updates are not counted: they leave no trace but the missing ``shadow_loop`` flag of a record
(cover point ``cover_stale_update``). The scheduler's loop gate sees only the stored updates
(``loop_upd_stored_o``), so a dropped update never opens the gate. The generation is 4 bits: an
update would have to wait in the loop engine across 16 STARTs of its channel to be mistaken for
a current one.

Host commit on the boundary cycle
---------------------------------

The timing contract of :doc:`../architecture` ("Host shadow commits") is implemented by the
ordering of the flag updates in one cycle: the slot load samples ``host_pending`` before the
cycle's updates, a SHADOW command's set wins over the load's clear, and the host-shadow RAM is
read-first. Hence, for the load at cycle ``R`` that opens a boundary:

* a commit landing before ``R`` is pending at ``R``: it applies at this boundary (flag
  ``shadow_host``), overriding a loop update for the same boundary;
* a commit landing at ``R`` is not seen by the sample and not by the read-first RAM read; it
  stays pending and applies at the next boundary;
* a commit landing after ``R`` applies at the next boundary;
* a commit while a slot of the channel continues an epoch (no boundary) stays pending.

Port sharing and hazards
------------------------

* A channel has at most one slot in flight (the scheduler grants a channel only after its
  ``slot_done``; the lane asserts it), so a load never reads a context whose store is still to
  come, and an accumulator read never meets the write of the same channel (asserted).
* The lane has priority on the context read port (over READ) and on the context write port
  (over START); the waiting command keeps its valid and payload (asserted stable).
* START, SHADOW and READ are accepted one at a time by the command port.

Physical implementation
-----------------------

The context and accumulator RAMs of the handset are above the 4,096-bit limit of the ASAP7 flow
(64 x 392 and 64 x 513 bits) and need a read and a write in the same cycle. The platform has no
two-port macro of that size; the technology mapping of ``acg_ram_2p`` (:doc:`../common_cells`)
must build them from banked one-port macros or flops. This is not done yet and is listed in
:doc:`../known_issues`.

Assertions
----------

Command valid known and stable until ready; legal operation codes; the LFSR search starts only
when idle; lane request signals known; load and store of one cycle on different channels;
accumulator read and write of one cycle on different channels; a loop update's channel and
generation known; a stored update of the current generation; a START writing the new
generation into the context; configuration check at elaboration (``NCL >= 2``, a power of
two). Cover point: an update dropped for its generation.

Verification
------------

The channel state RAM has no harness of its own: it is exercised inside the lane tests
(:doc:`lane`, "What was run"), which start channels through the command port, commit host
shadows around the boundary cycle (``lane_shadow_same_cycle``) and check every epoch against
the reference model. ``lane_loop_update`` drives the loop-update
port (updates for ``e + 2``, stale updates, a host commit on the same boundary). ``make
lint-handset lint-wearable`` and ``make elab`` are clean with ``acg_top`` as top; Verible
format and lint are clean on the file. Not run: synthesis, timing, coverage.

After the run generation was added: the same lint, elaboration and format checks, the 19
``lane_*`` tests (the harness's updates carry the generation the test expects from its own
START count, 0 after reset and +1 per START) and the top-level tracking tests (records carry
the generation, checked against the model). No test yet sends an update of an earlier run
(the stale-generation drop, cover point ``cover_stale_update``); it comes with the top-level
handover tests, written separately.
