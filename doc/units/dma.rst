Results DMA (``acg_dma``)
=========================

The results DMA writes the block's records into rings in system memory through the AXI4
manager port: epoch records (one per channel and epoch, assembled here from the tracking-loop
engine's epoch stream), correlation-map dumps of the acquisition engine and sample snapshots.
It also carries the acquisition job queue's descriptor reads. Its contract is
:doc:`../interfaces` ("Results DMA"), :doc:`../formats` ("Epoch record", "Rings and ring
indices") and the ring registers of :doc:`../registers` ("Results DMA rings").

Files: ``rtl/dma/acg_dma_pkg.sv`` (ring geometry, depths, register indices, internal words),
``rtl/dma/acg_dma.sv`` (top of the unit, resets, crossings), ``rtl/dma/acg_dma_rec_epoch.sv``
(epoch-record assembly), ``rtl/dma/acg_dma_ring.sv`` (one ring: input, beat queue, burst
planning, bursts in flight), ``rtl/dma/acg_dma_ring_regs.sv`` (registers, run state, write
index, error log, coalescing of one ring), ``rtl/dma/acg_dma_beat_fifo.sv`` (RAM-based beat
FIFO), ``rtl/dma/acg_dma_regs.sv`` (register window decode), ``rtl/dma/acg_dma_wr_issue.sv``
(burst arbitration and write issue, core clock), ``rtl/dma/acg_dma_axi_wr.sv`` (AXI4 write
channels, bus clock), ``rtl/dma/acg_dma_axi_rd.sv`` (AXI4 read channels, bus clock).

Block diagram
-------------

::

                          core clock                                   |  bus clock
                                                                       |
  epoch stream --> record assembly --> ring 0 (epoch) ---+             |
  (loop engine)    (8 or 6 beats)      queue 64 beats    |             |
                                                         v             |
  map beats -----------------------> ring 1 (map) ---> write issue --AW FIFO (4)--> AXI write
                                     queue 32 beats    (round robin, --W FIFO (16)-> channels
  snapshot beats ------------------> ring 2 (snap) --> 16 bursts in   |             (W buffer
                                     queue 32 beats     flight)  <-B FIFO (4)---    32 beats)
                                                                       |
  register window <--> ring registers 0..2 (run state, WR, RD, errors, coalescing)
                                                                       |
  read client --------------------------------------------AR FIFO (4)--> AXI read channels
  (job queue)  <------------------------------------------R FIFO (16)---  (bursts of <= 16)

Ports and parameters
--------------------

The ports are those of :doc:`../interfaces` ("Results DMA"). The epoch input is one valid/ready
stream from the tracking-loop engine, which merges the lanes:

.. code-block:: text

   clk_core_i, rst_core_ni, clk_bus_i, rst_bus_ni
   epoch_valid_i, epoch_ready_o, epoch_i : epoch_rec_in_t   from acg_loop rec_*
   map_valid_i, map_ready_o, map_i : rec_beat_t            correlation-map ring input
   snap_valid_i, snap_ready_o, snap_i : rec_beat_t         snapshot ring input
   rd_req_valid_i, rd_req_ready_o, rd_req_i : dma_rd_req_t read client (descriptor fetch)
   rd_rsp_valid_o, rd_rsp_ready_i, rd_rsp_o : dma_rd_rsp_t
   reg_req_valid_i, reg_req_i : reg_req_t                  ring register window, pulse
   reg_rsp_valid_o, reg_rsp_o : reg_rsp_t                  answer, pulse, two cycles later
   axi_req_o : axi_req_t, axi_rsp_i : axi_rsp_t            AXI4 manager (bus clock)
   evt_ring_o[3], evt_error_o, idle_o

Parameters: ``Cfg`` and the struct types ``epoch_rec_in_t``, ``rec_beat_t``,
``dma_rd_req_t``, ``dma_rd_rsp_t``, ``reg_req_t``, ``reg_rsp_t``, ``axi_req_t``,
``axi_rsp_t``. The widths of ``rec_beat_t`` (129 bits), ``dma_rd_req_t`` (48) and
``dma_rd_rsp_t`` (131) are checked at elaboration. No valid of the unit depends on a ready in
the same cycle and no ready on the matching valid, so the unit closes no combinational loop
with a neighbour that follows the same rule.

Rings
-----

.. list-table::
   :header-rows: 1

   * - ring (AXI ID)
     - slot (beats)
     - records
     - input queue
     - when full
   * - 0 epoch records
     - ``4 + num_fingers/2``: handset 8 (128 bytes), wearable 6 (96 bytes)
     - fixed: every record fills its slot, slots follow each other without a gap
     - 64 beats (eight handset, ten wearable records)
     - the queue holds records; when it has no room for a whole record the newest record is
       taken and dropped, counted in RING_DROPPED
   * - 1 correlation map
     - ``1 + gc_sections * gc_taps / 4``: handset 513, wearable 33 (one header beat and 32
       bits per hypothesis, the widest format)
     - variable: a record ends at its ``last`` beat and starts the next slot; a longer one is
       cut at the slot size
     - 32 beats and four record lengths
     - back-pressure on ``map_ready_o``; nothing is lost
   * - 2 snapshot
     - 256 (one 4 KiB page)
     - variable, as the map ring
     - 32 beats and four record lengths
     - back-pressure on ``snap_ready_o``

The same ring engine (``acg_dma_ring`` with ``acg_dma_ring_regs``) serves all three; the
parameters ``SlotBeats``, ``QueueBeats`` and ``FixedRecords`` select the geometry and the record
kind. Each ring owns base, size, write index, host read index, coalescing count and timeout,
status, error log and drop count; nothing is shared between rings except the write issue and
the crossings, which never wait on a ring other than the one they serve.

Run state
   ``Idle`` (disabled), ``Check`` (one cycle after an enable write whose base is 4 KiB aligned,
   has no address bit above 39 and whose size code is 1..16), ``Run`` (enabled) and ``Drain``
   (disabled or stopped on an error: bursts already issued complete, nothing new is issued).
   ``Check`` adds the ring's byte size ``slot bytes << size code`` to the base (one 41-bit
   add) and refuses the enable when the ring would pass the end of the 40-bit address space;
   otherwise the run starts with RING_WR and RING_RD at 0. Any other enable (misaligned base,
   base above 40 bits, size code 0 or above 16, or an enable while checking or draining) is
   refused: RING_STATUS bit 2, no burst, no error event. Drain returns to Idle once no burst
   of the ring is in flight; its unissued queued beats are then discarded.

Record input
   A ring keeps a record when it runs at the record's first beat; a record that starts while
   the ring does not run, or the rest of a record during which the ring stopped, is taken and
   discarded. The beat queue (``acg_dma_beat_fifo``: a two-port RAM behind a three-entry
   output FIFO, one push and one pop per cycle) holds the kept beats until their burst is
   issued.

Epoch-record assembly
---------------------

``acg_dma_rec_epoch`` takes one ``epoch_rec_in_t`` into a record register (the whole record,
formatted in the layout of :doc:`../formats`, "Epoch record") and sends it to ring 0 one beat
per cycle; the next record is taken in the cycle the last beat leaves, so back-to-back records
stream without a gap (one beat per core cycle). A record is kept only when the epoch ring runs
and its queue has room for the beats still in the register plus this whole record; otherwise
it is taken and dropped at once, and counted when the ring runs. The loop engine therefore
waits at most one record time (``SlotBeats`` cycles) and is never held by memory.

Layout reference (beat, bits: field; a beat is a little-endian 128-bit word at slot offset
``16 * beat``):

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field (source in ``epoch_rec_in_t``)
   * - 0
     - [7:0], [15:8], [31:16], [63:32], [111:64], [119:112], [127:120]
     - ``RecEpoch`` (0x01), ``epoch.chan``, ``epoch.flags``, ``epoch.epoch_idx``,
       ``epoch.start_idx``, ``band``, ``lock``
   * - 1
     - [47:0], [61:48], [95:64], [127:96]
     - ``epoch.end_idx``, ``epoch.code_chip``, ``epoch.code_frac``, ``epoch.carr_phase``
   * - 2
     - [31:0], [63:32], [95:64], [127:96]
     - ``epoch.carr_cycles``, ``epoch.code_rate``, ``epoch.carr_rate``, ``cn0``
   * - 3
     - [31:0], [63:32], [95:64], [99:96], [127:100]
     - ``pll_disc``, ``fll_disc``, ``dll_disc``, ``epoch.gen`` (the channel's run generation),
       0
   * - 4 + f/2
     - [64(f mod 2) +: 32], [64(f mod 2) + 32 +: 32]
     - ``epoch.acc_i[f]``, ``epoch.acc_q[f]``

Bits [63:62] of beat 1 are 0. The channel field is 8 bits; ``num_channels`` above 256 is
refused at elaboration.

Burst planning and packing
--------------------------

Each ring keeps its issue position: the beat offset in the ring, the slot index and the beat
within the slot. From it, three register stages plan the next burst (one add or compare chain
per stage at the core clock):

1. distances to the 4 KiB page end, the ring end and the slot end, the remaining length of the
   record at the issue position (variable records), the number of freed slots (up to the
   number a burst can reach), the number of beats queued and not yet issued, and the burst
   address ``base + 16 * offset`` (one 40-bit add); the queued count and the record length
   are registered together, so that both describe the same input beats (with the count one
   cycle ahead, a burst could reach a record's last beat while its length still read as
   unknown, and would then not end the record);
2. the burst length: the least of 16 beats, the page end, the ring end, the room in freed slots
   and the record end, when that many beats are queued (a full burst); for the epoch ring
   also a shorter burst up to the end of a slot once the input has paused (the last record of
   a group is not held waiting for more);
3. the records the burst completes, the position after it and whether it ends at the ring
   end.

A burst is requested from the write issue when the plan is valid, the ring runs and fewer than
eight of its bursts are in flight; after a grant the plan is recomputed (the request returns
four cycles after the grant, well inside the 9 to 17 cycles a burst occupies the issue). Every
burst is INCR with 16-byte beats, 1 to 16 beats, all strobes set, AWCACHE 0b0011, AWPROT,
AWLOCK and AWQOS 0, AWID = ring index. It never crosses a 4 KiB boundary (the ring base is 4 KiB
aligned and the page distance limits every burst), never passes the ring end, never passes a
record end of a variable-record ring, and never writes a slot the host has not freed (slot
``i`` is writable while ``i - RING_RD < size``).

Packing: epoch records are contiguous in the ring, so the epoch ring writes 16-beat bursts
across record boundaries (two handset records, or two and two thirds wearable records, per
burst); only page and ring ends, the host's read index and a pause of the input shorten a
burst.

Write issue and the AXI4 write channels
---------------------------------------

``acg_dma_wr_issue`` (core clock) grants one ring burst at a time, round robin among the
requesting rings, when no burst is being sent, its command register is free and fewer than 16
write bursts are in flight. The command goes to the AW crossing and the burst's beats follow
into the W crossing, one per cycle, WLAST on the last, so the beats of every burst are
contiguous and in command order. A burst takes ``len + 1`` core cycles of the issue.

``acg_dma_axi_wr`` (bus clock) collects beats in a 32-beat write buffer and moves a command to
the AW register only when all beats of its burst are in the buffer; a burst's beats go out on W
from the cycle after its AW handshake. W is therefore never stalled by the manager inside a
burst, and with the next burst already buffered consecutive bursts leave back to back.
BREADY is the B crossing's ready; B responses go to the core clock unchanged and are routed to
their ring by BID (the read ID never has a write response).

Read path
---------

``acg_dma_axi_rd`` (bus clock) splits a read request (beat address, 1 to 255 beats) into INCR
bursts of up to 16 beats that never cross 4 KiB, ARID 3, up to four bursts in flight. R beats
return in order (one ID) through the R crossing with their response code and ``last`` on the
final beat of the request. RREADY is the crossing's ready.

Write index and ordering
------------------------

Every record's data is written and acknowledged before the ring index that exposes it. The
argument:

* a burst is issued only from beats already in the ring's queue, and its completion entry
  (address, records whose last beat it carries) enters the ring's in-order tracker in the
  cycle of the grant;
* write responses of one AXI ID return in issue order (AXI4 ordering for one ID); each ring
  uses its own ID, so the B response of a ring completes that ring's oldest burst in flight;
* RING_WR advances only by the records the completed burst ends, and only when its response
  is OKAY and no error came earlier in the run. A record whose beats span two bursts ends in
  the later one, whose response comes after the earlier one's; so when RING_WR passes a record
  every one of its beats has an OKAY response;
* RING_WR is the flop the register window reads and the coalescing counter counts: the
  threshold event follows the index, never precedes it.

The ring assertion ``wr_behind_acked`` checks the last point against an independent count of
acknowledged beats.

Ring-full policy
----------------

The ring holds ``WR - RD`` unread records; RING_STATUS bit 3 shows ``WR - RD = size``. No burst
writes a slot that is not free, so an unread record is never overwritten. Records then wait in
the ring's queue. The epoch ring drops the newest record offered when its queue has no room for
it (counted in RING_DROPPED, saturating), so the loop engine and the lanes are never held by
memory; records already queued are the oldest and are written in input order once the host
frees slots. The correlation-map and snapshot rings back-pressure their producers instead and
lose nothing.

Interrupt coalescing
--------------------

Per ring, ``evt_ring_o[r]`` (IRQ_STATUS bits 8..10 in the register file) pulses:

* by count: once for every ``count`` records exposed (RING_CTRL [31:16]; 0 counts as 1); the
  records beyond the count when an event fires stay pending for the next event, so ``n``
  records exposed give exactly ``n / count`` count events;
* by timeout: when RING_TIMEOUT is non-zero and the oldest pending record has waited that many
  core cycles since it was exposed (or since the last event, for records carried over); this
  event covers every pending record. The timer does not restart on later records.

The event is registered: it follows the completion that reaches the count by two core cycles.
Rewriting RING_CTRL while the ring runs changes only the count.

Error stop
----------

The first non-OKAY write response (SLVERR or DECERR) of a ring in a run stops that ring: its
state goes to Drain, RING_WR stays at the records acknowledged before the failing burst, the
burst's address and response are logged (RING_ERR_ADDR, RING_ERR_RESP with its valid bit),
RING_STATUS bit 1 is set and ``evt_error_o`` pulses once (IRQ_STATUS bit 3). The ring's bursts
already in flight complete on the bus (their beats are delivered, as AXI requires) but expose
nothing; its unissued beats are discarded when the last response has come. Other rings keep
their state, their queue and their bursts: the write issue never waits on a stopped ring, and
a stopped ring's writes stay inside its own slots. The host clears bit 1 and enables the ring
again.

Clocks, resets and crossings
----------------------------

.. list-table::
   :header-rows: 1

   * - crossing
     - cell, depth
     - what crosses
   * - core -> bus
     - ``acg_fifo_async``, 4
     - write burst commands (ID, address, length)
   * - core -> bus
     - ``acg_fifo_async``, 16
     - write beats (data, last)
   * - bus -> core
     - ``acg_fifo_async``, 4, never back-pressured at the core side
     - write responses (ID, response)
   * - core -> bus
     - ``acg_fifo_async``, 4
     - read requests
   * - bus -> core
     - ``acg_fifo_async``, 16
     - read beats
   * - bus reset -> core
     - ``acg_rst_sync``
     - the core side is reset by either reset: a bus reset resets the interconnect too, so
       the bursts in flight and their responses are gone; the register window alone is on
       the core reset (below)
   * - rings' reset -> register window
     - ``acg_sync``, 2 stages
     - the core side's bus-caused reset as a level (``rings_run``) for the register window
   * - bus-side idle -> core
     - flop on the bus clock, ``acg_sync``, 2 stages
     - the write and read engines' idle (no beat buffered, no AW or AR pending, no response
       owed, no drain running) into ``idle_o``
   * - core reset -> bus
     - ``acg_rst_sync``
     - the bus side sees a core reset as a level and drains (below); it is reset only by the
       bus reset

Core reset alone
   The AXI4 interconnect is not reset, so the manager port must finish what it started. While
   the core side is in reset, and until then, the bus side loads no new AW or AR. A burst whose
   AW is pending or accepted has all its beats in the write buffer (the AW waits for them), so
   its beats go out and its B response is accepted (BREADY high) and dropped; beats of bursts
   without an AW are discarded. A read burst already issued has its R beats accepted and
   dropped, and the request being split is abandoned. The crossings were reset with the core
   side, so nothing of the old run reaches the new one; normal work resumes once the core side
   is out of reset and the last such burst is answered (new commands wait in the crossings).

Register window across resets
   ``acg_dma_regs`` is reset by ``rst_core_ni`` only, so its request/answer pipe is never
   cleared by a bus reset: every access ``acg_regs`` forwards is answered two cycles later,
   which the register file relies on (it waits with no timeout). While the rings are held in a
   bus-caused reset, as seen through ``rings_run``, every access answers SLVERR and changes
   nothing; the rings read their reset values afterwards. The two synchronizer cycles at the
   start of a bus reset may still answer OKAY with a reset value (or drop a write into a ring
   that is being reset); that access's answer is dropped by ``acg_axil_sub`` anyway, whose bus
   side the same reset clears.

Idle
   ``idle_o`` is high when no record is held or queued, no burst is being sent or in flight, no
   read is outstanding, and the bus side is idle as well. The core side counts every burst and
   read until its answer is back, so in normal operation the bus side's idle adds nothing; it
   covers the drain after a core reset alone, when the bus side still finishes bursts that the
   core side has forgotten. The bus-side term arrives three core cycles late (flop and two
   synchronizer stages) and reads 0 (busy) for two cycles after a reset.

The constraints are those of the common cells (:doc:`../common_cells`): the asynchronous FIFO's
gray pointers and storage need a maximum delay of one destination clock period.

Latency and throughput
----------------------

* Register access: the answer pulses two core cycles after the request; a write takes effect
  in the cycle after the request.
* A kept epoch record's first beat enters the ring queue one cycle after the record is taken;
  a beat is at the queue output three cycles after it is pushed; the burst is planned within
  three more cycles once its beats are queued, and its first beat reaches WDATA about ten core
  cycles after the record was taken on an idle bus (write buffer: the AW waits for the whole
  burst).
* RING_WR moves one core cycle after the last write response of the record leaves its
  crossing; the threshold event one cycle after that.
* Throughput: one beat per core cycle into each ring queue; 16 beats per 17 core cycles through
  the write issue; one W beat per bus cycle on the AXI4 port while the next burst is buffered.
  The core clock (409.2 MHz) is faster than the bus clock (400 MHz), so the bus side sets the
  rate for coalesced epoch records.

Timing design
-------------

At the core clock (2.444 ns) each stage holds at most one wide add or compare: the burst
address (40-bit add) and the distances are stage 1 of the plan; the length choice (5-bit
compares and small constant adds) stage 2; the record count and position after the burst
stage 3. RING_WR (32-bit add), the slot limit ``RING_RD + 2^size`` and the full flag (32-bit
subtract) are separate registers; the coalescing compares and adds run in parallel on flops
and the hit flags only select a result. The enable's end check (41-bit add) has its own cycle.
``make synth`` has not been run. A rough check was: Yosys synthesis of the handset unit (the
RAM models left out as black boxes), ABC mapping to the ASAP7 RVT slow-corner cells and
OpenSTA without placement, buffering or wires. Leaving out the delay of the unbuffered
high-fanout nets (the crossing pointers and the beat selects, which buffering splits), the
longest register-to-register path has about 1.0 ns of gate delay at the core clock and 1.3 ns
at the bus clock, both in the pointer logic of the asynchronous FIFO cells. The unbuffered nets
themselves fail timing in that run, so it is an estimate of logic depth, not a sign-off.

Assertions
----------

Each module ends with its assertions: handshake stability on every valid/ready port, known
valids, one-hot ring writes and grants, counter bounds (queue accounting, beats owed, bursts in
flight per ring and in all, read requests outstanding, W buffer bursts), burst shape (1..16
beats, within the page and the ring, address matching the issue position), WLAST on beat
AWLEN + 1, no write into a slot the host has not freed, and the exposure check above.

What was run
------------

* Lint: ``make lint-handset lint-wearable`` (Verilator 5.052 ``-Wall`` with assertions,
  verilated, and slang ``-Wextra -Werror`` on ``acg_top`` of each configuration) clean;
  Verible format (``--verify``) and Verible lint with the project rules clean on every file of
  ``rtl/dma``.
* Elaboration: ``make elab`` (Yosys with read_slang, both configurations and the cells) clean:
  no latch, loop or multiple driver.
* Unit tests: ``make test TESTS='dma_*'`` runs the 31 tests of the unit harness
  (``dv/tb/dma``: cocotbext-axi memory with random pauses and planned error responses, the
  AXI4 protocol checker bound into the unit, the record packing of the reference model,
  scoreboards for every burst, record, write index and event) in both configurations; all 31
  pass, including the test that proves the ordering check fires. Measured there: write-data
  utilization of coalesced epoch records 96.3 % on the handset (15.9 beats per burst on
  average) and 86.7 % on the wearable (requirement: 80 %); bursts at every slot and 4 KiB
  boundary over four ring laps; queued records leave in 16-beat bursts; ring wrap over 16 laps
  with a lagging host; SLVERR and DECERR stop only the failing ring at the failing record with
  address and response logged; 129 ``RING_WR`` values read while B responses were held back
  (31 of them with written but unacknowledged records) exposed only acknowledged records; the
  epoch input waited at most 7 core cycles with the ring full; a core reset alone under
  traffic left no burst open on the bus.
* After the register window moved to the core reset and ``idle_o`` took the bus side in:
  the same lint, ``make elab`` and ``make test TESTS='dma_*'`` (31 of 31 pass, both
  configurations), and the top-level register tests ``top_regs*`` (``top_regs_reset_*``, bus
  reset under register traffic, passes in both configurations).
* Rough timing estimate (see "Timing design"): Yosys, ABC and OpenSTA on the unit alone.
* After the run generation entered beat 3 (bits [99:96]): the same lint and ``make elab``, the 31
  ``dma_*`` tests (their random records carry generation 0; utilization 96.3 % handset, 86.7 %
  wearable, as before) and the top-level record tests of :doc:`regs` pass; the reference
  model's record packing puts ``gen`` there too.
* Not run: ``make synth`` and ``make pnr``, formal proofs, coverage and mutation runs;
  the enable refusal of a ring that would pass 2^40 is not yet covered by a test.
