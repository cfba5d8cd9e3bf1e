Tracking-loop engine (``acg_loop``)
===================================

The tracking-loop engine closes the carrier and code loops of every channel. It takes each
closed epoch of each lane (``epoch_out_t``), runs a Costas or pilot PLL with an atan2
discriminator, a cross/dot FLL and a normalized early-minus-late envelope DLL, filters the
errors with an FLL-assisted second- or third-order carrier filter and a first- or second-order
code filter, writes the new NCO words into the lane's loop shadow (``loop_upd_t``) and passes
the epoch on to record assembly with its discriminator values (``epoch_rec_in_t``).

The loop mechanisms follow chapter 3 of *Analysis and implementation of a Doppler-effect
mitigation algorithm for GPS receivers on an FPGA using the LEON soft processor*: the Costas
discriminators of section 3.4.1 (the arctangent one, table 3.1), the frequency discriminator
atan2(cross, dot) of section 3.4.2 (table 3.2), the FLL-assisted loop filter and its noise
bandwidth coefficients of section 3.4.3, the carrier NCO of section 3.4.4, the normalized
early-minus-late envelope discriminator of section 3.5.1 (table 3.3) with its gain ``4 Bn`` and
the carrier aiding of the code NCO scaled by the code-to-carrier frequency ratio of section
3.5.2.

This page is the numeric specification of the engine: every value the engine writes (loop
updates, discriminator fields of the record, state read back) follows from the equations here
with integer arithmetic only. Notation: ``floor(x / 2^k)`` is the arithmetic right shift,
``sat_n(x) = min(max(x, -2^(n-1)), 2^(n-1) - 1)``, ``bitlen(m)`` is the number of bits of the
non-negative integer m (``bitlen(0) = 0``), ``|x|`` the exact absolute value. All intermediate
values are exact integers unless a step says otherwise.

Files: ``rtl/loop/acg_loop_pkg.sv`` (widths, formats, arctangent table, parameter and state
layouts), ``rtl/loop/acg_loop.sv`` (top of the unit, RAMs and port multiplexing),
``rtl/loop/acg_loop_issue.sv`` (lane arbitration, interlock, credits),
``rtl/loop/acg_loop_disc.sv`` (discriminators), ``rtl/loop/acg_loop_norm.sv`` (block
normalization), ``rtl/loop/acg_loop_cordic.sv`` (pipelined CORDIC),
``rtl/loop/acg_loop_dll.sv`` (envelopes and DLL ratio), ``rtl/loop/acg_loop_div.sv``
(pipelined restoring divider), ``rtl/loop/acg_loop_term.sv`` (coefficient multiply and
scale), ``rtl/loop/acg_loop_filt.sv`` (loop filters and NCO words),
``rtl/loop/acg_loop_out.sv`` (record buffer read-out and update queues),
``rtl/loop/acg_loop_regs.sv`` (register window), ``rtl/loop/acg_loop_delay.sv`` (pipeline
delay of side-band fields). The file list ``rtl/acg_rtl.f`` holds them in dependency order under
"Tracking-loop engine".

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``Cfg``
     - ``acg_pkg::acg_cfg_t``; uses ``num_lanes`` (NL), ``num_channels`` (NC),
       ``num_fingers`` (NF)
   * - ``epoch_out_t``, ``loop_upd_t``, ``epoch_rec_in_t``, ``chan_idx_t``
     - types from ``ACG_TYPEDEF_CORE(Cfg)``; the defaults are those of the file list's
       configuration (expanded in ``acg_loop_pkg``), so the engine builds as a top of its own
   * - ``reg_req_t``, ``reg_rsp_t``
     - register access types, default ``acg_pkg::reg_req_t`` and ``acg_pkg::reg_rsp_t``
   * - ``RecDepth``
     - record buffer entries (default 16, power of two, 4..64): epochs in flight or waiting
       for record assembly
   * - ``UpdDepth``
     - loop-update queue entries per lane (default 8, 2..64)

Constants of ``acg_loop_pkg``: ``LoopSets`` = 8 coefficient sets, ``CordicIters`` = 15,
``ErrWidth`` = 16 (discriminator outputs), ``StateFracBits`` = 20.

Ports
-----

The ports are those of :doc:`../interfaces` ("Tracking-loop engine"); all in the core clock
domain.

.. code-block:: text

   clk_i, rst_ni
   epoch_valid_i[NL], epoch_ready_o[NL], epoch_i[NL] : epoch_out_t   from the lanes
   upd_valid_o[NL], upd_ready_i[NL], upd_o[NL] : loop_upd_t          to lane l (valid/ready)
   rec_valid_o, rec_ready_i, rec_o : epoch_rec_in_t                  to record assembly
   reg_req_valid_i, reg_req_i : reg_req_t                            window 0x0A000..0x0AFFF
   reg_rsp_valid_o, reg_rsp_o : reg_rsp_t                            answer, one cycle later
   upd_stored_o[NL], upd_stored_chan_o[NL] : chan_idx_t              upd handshake of lane l
   idle_o                                                            Q-Channel idle term

``epoch_ready_o[l]`` is combinational from ``epoch_valid_i[l]``, ``epoch_i[l].chan`` and the
engine's state (never the other way round). ``upd_stored_o[l]`` is
``upd_valid_o[l] && upd_ready_i[l]`` and ``upd_stored_chan_o[l]`` is ``upd_o[l].chan``. The
scheduler's loop gate does not use them: it takes the update (``upd_o[l]``, for its target
epoch) qualified by the lane's ``loop_upd_stored_o``, because the channel state RAM drops an
update of an earlier run of the channel (:doc:`chanram`, "Run generation"); ``acg_top`` leaves
the two outputs unconnected.

``idle_o`` (from flops) is high when no epoch is in flight (issued and not retired), no record
entry is open, complete or being read, the record FIFO and every update queue are empty, and no
register command is running; ``acg_top`` ANDs it into the Q-Channel's idle term. An epoch the
lane offers but the engine has not taken is the lane's (its epoch output is part of that term).

Epoch processing order
----------------------

Every epoch offered on ``epoch_i`` is processed exactly once, and the epochs of one channel are
processed in the order the lane emits them (a lane emits a channel's epochs in order and the
engine never holds two epochs of one channel at a time). Each processed epoch produces one
record on ``rec_o`` and at most one loop update. Records leave in the order the engine accepted
the epochs; across lanes that order is the engine's round-robin arbitration and is not part of
the numeric contract (a checker compares per channel). Everything below is per channel and per
processed epoch e, in terms of the channel's *parameters* (host-written, :ref:`loop-params`),
its *state* (engine-written, :ref:`loop-state`) and the epoch's fields.

Finger roles
------------

Each channel has a finger map in its parameters: the early finger ``fe``, the prompt finger
``fp`` and the late finger ``fl`` (each ``0 .. NF-1``; reset map 0, 1, 2). The engine uses

* ``IP, QP = acc_i[fp], acc_q[fp]`` (prompt),
* ``IE, QE = acc_i[fe], acc_q[fe]`` (early), ``IL, QL = acc_i[fl], acc_q[fl]`` (late),

as signed 32-bit integers. Other fingers pass to the record only. The map is the host's
choice: plain early, prompt and late fingers of the finger profile in use (for instance taps
C-1, C, C+1), or for BOC signals the fingers of a narrower pair; a strobe finger can be mapped
as both early and late to no purpose, as the DLL then reads zero.

Initialization epochs
---------------------

Epoch e is an *initialization epoch* when any of these holds:

* the channel's state is not valid (after reset, or after a RESET command);
* ``epoch_idx = 0`` (the first epoch after a START);
* ``flags.shadow_host`` is set (a host shadow commit took effect at the epoch's start);
* the channel's parameter ``enable`` is 0;
* the channel's parameter ``override`` is 1.

An initialization epoch starts from a zero filter state and re-bases the loop on the NCO words
the epoch actually ran with (its ``carr_rate`` and ``code_rate`` fields):

``BC = carr_rate`` (signed), ``BK = code_rate`` (unsigned), ``A = V = C = 0``, ``n = 0``,
and the FLL has no reference (``e_f = 0``).

Otherwise the filter state ``A, V, C``, the base words ``BC, BK`` and the epoch count ``n`` are
the channel's stored state.

Prompt normalization
--------------------

The PLL and FLL work on the prompt scaled to 16 bits. For a pair of signed integers ``(a, b)``
the *block normalization* ``N16(a, b)`` is

``m = max(|a|, |b|)``, ``s = max(0, bitlen(m) - 15)``,
``N16(a, b) = (floor(a / 2^s), floor(b / 2^s))``,

both results in ``-2^15 .. 2^15 - 1``. The normalized prompt is
``(Ip, Qp) = N16(IP, QP)``.

CORDIC arctangent
-----------------

``ATAN2C(x, y, pilot)`` is the angle of the vector ``(x, y)`` (x, y 16-bit signed), in units of
2^-16 cycle, computed by a CORDIC in vectoring mode with ``CordicIters`` = 15 iterations.

Pre-rotation
   If ``x < 0``: ``x0 = -x``, ``y0 = -y`` and ``z0 = 2^17`` when ``pilot = 1``, else
   ``z0 = 0``. Otherwise ``x0 = x``, ``y0 = y``, ``z0 = 0``.

Iterations
   ``X_0 = 4 x0``, ``Y_0 = 4 y0`` (20-bit signed; two guard bits), ``Z_0 = z0`` (18-bit,
   units of 2^-18 cycle, arithmetic modulo 2^18). For ``i = 0 .. 14``:

   * if ``Y_i >= 0``: ``X_{i+1} = X_i + floor(Y_i / 2^i)``,
     ``Y_{i+1} = Y_i - floor(X_i / 2^i)``, ``Z_{i+1} = Z_i + ATAN[i]``;
   * else: ``X_{i+1} = X_i - floor(Y_i / 2^i)``, ``Y_{i+1} = Y_i + floor(X_i / 2^i)``,
     ``Z_{i+1} = Z_i - ATAN[i]``;

   with ``Z`` reduced to the signed range ``-2^17 .. 2^17 - 1`` after each step (two's
   complement wrap). X and Y never leave the 20-bit range (the CORDIC gain is 1.6468 and
   ``|(X_0, Y_0)| <= 2^17 sqrt(2)``), so they need no reduction.

Table
   ``ATAN[i] = round(2^18 * atan(2^-i) / (2 pi))``, i = 0 .. 14:
   32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3.

Result
   ``ATAN2C(x, y, pilot) = floor(Z_15 / 4)``, a signed 16-bit value in cycles x 2^16.

With ``pilot = 1`` the result covers the full circle ``-0.5 .. 0.5`` cycle (four-quadrant
atan2). With ``pilot = 0`` (Costas) a vector in the left half-plane is turned by half a cycle
first, so the result is ``atan(y/x)`` in ``-0.25 .. 0.25`` cycle and a data-bit sign change of
the prompt does not change it. ``(0, 0)`` gives the sum of the table (72,729 / 4, floor: 18,182);
it is a defined value, not an error.

Phase discriminator (PLL)
-------------------------

``e_p = ATAN2C(Ip, Qp, pilot)``: the carrier phase error in cycles x 2^16 (signed 16 bits). A
positive value means the received carrier leads the replica. The parameter ``pilot`` selects
the four-quadrant PLL for dataless (pilot) components and the Costas PLL (two-quadrant, data
insensitive, section 3.4.1 of the tracking-loop thesis) for data components.

Frequency discriminator (FLL)
-----------------------------

The FLL compares the normalized prompt of epoch e with the normalized prompt of the previous
epoch of the channel, kept in the channel's FLL reference ``(Ir, Qr)`` with its epoch index
``er`` (eight bits, ``epoch_idx mod 256``) and a reference flag ``rv``:

``cross = Ir * Qp - Ip * Qr``, ``dot = Ir * Ip + Qr * Qp`` (exact),
``(cx, dt) = N16(cross, dot)``,
``e_f = ATAN2C(dt, cx, pilot)`` (cycles per epoch x 2^16, signed 16 bits)

when the FLL has a reference: epoch e is not an initialization epoch, ``rv = 1`` and
``er = (epoch_idx - 1) mod 256``. Otherwise ``e_f = 0``. Note the argument order: ``dt`` is the
x argument and ``cx`` the y argument of ``ATAN2C``.

After every processed epoch the reference becomes ``(Ir, Qr) = (Ip, Qp)`` of epoch e,
``er = epoch_idx mod 256`` and ``rv = !flags.partial`` (a partial first epoch is too short to
serve as a phase reference).

With ``pilot = 0`` the FLL is the two-quadrant ``atan(cross/dot)``: a data-bit change between
the two epochs turns both cross and dot and leaves ``e_f`` unchanged. Its pull-in range is
then +-0.25 cycle per epoch (+-250 Hz at 1 ms epochs); with ``pilot = 1``, +-0.5 cycle.

Code discriminator (DLL)
------------------------

Envelope approximation
   ``env(I, Q) = max(M, M - floor(M / 8) + floor(m / 2))`` with ``M = max(|I|, |Q|)`` and
   ``m = min(|I|, |Q|)``. Relative to ``sqrt(I^2 + Q^2)`` the error lies between -3.0 % and
   +0.8 %; it is exact when Q or I is zero.

Ratio
   ``EE = env(IE, QE)``, ``EL = env(IL, QL)``, ``num = EE - EL``, ``den = EE + EL``;
   ``s = max(0, bitlen(den) - 16)``, ``d = floor(den / 2^s)``, ``r = floor(|num| / 2^s)``
   (so ``r <= d < 2^16``);
   ``q = floor(r * 2^15 / d)`` when ``d > 0``, else ``q = 0``;
   ``e_d = -min(q, 2^15 - 1)`` when ``num < 0``, else ``e_d = min(q, 2^15 - 1)``.

``e_d`` is ``(|E| - |L|) / (|E| + |L|)`` x 2^15 (signed 16 bits, magnitude at most 32767,
truncated towards zero). A positive value means the early finger sees more power: the replica
is late and the code rate must rise. The quotient is computed by a pipelined restoring divider
(one quotient bit per stage); there is no divide operator.

Loop filters
------------

Coefficients come from the coefficient set selected by the pull-in profile (below). A set holds
seven coefficients ``k = 1 .. 7``, each a 16-bit unsigned mantissa ``M_k`` and a 6-bit shift
``S_k``, value ``M_k * 2^-S_k`` NCO-word units per discriminator unit. The term of coefficient
k applied to error x (one of ``e_p``, ``e_f``, ``e_d``) is

``T_k(x) = floor(x * M_k * 2^20 / 2^S_k)`` (exact: a left shift by ``20 - S_k`` when
``S_k <= 20``, else an arithmetic right shift by ``S_k - 20``),

in state units of 2^-20 NCO-word unit (``StateFracBits`` = 20).

State variables: ``A`` (44-bit signed, the per-epoch increment of V: the frequency rate),
``V`` (52-bit signed, the carrier frequency correction), ``C`` (52-bit signed, the code
frequency correction), all in 2^-20 NCO-word units.

Carrier filter (FLL-assisted PLL, section 3.4.3 of the tracking-loop thesis):

* ``A' = sat_44(A + T_1(e_p) + T_2(e_f))``
* ``V' = sat_52(V + floor((A + A') / 2) + T_3(e_p) + T_4(e_f))``
* ``FC = sat_32(floor((floor((V + V') / 2) + T_5(e_p)) / 2^20))`` (carrier filter output,
  signed NCO-word units)

Code filter:

* ``C' = sat_52(C + T_7(e_d))``
* ``FK = sat_32(floor((floor((C + C') / 2) + T_6(e_d)) / 2^20))``

The halved sums are the bilinear (trapezoidal) integrators of the analog loop; the sums inside
``sat`` are exact. A second-order carrier loop uses ``M_1 = M_2 = 0`` (A stays 0); a pure FLL
uses ``M_1 = M_3 = M_5 = 0``; a first-order DLL uses ``M_7 = 0``.

Coefficients from the noise bandwidths (for the host; not computed by the engine). With the
epoch length ``T`` (s), the band sample rate ``fs`` (Hz), ``Sc = 2^32 / fs`` (NCO-word units
per Hz), the PLL noise bandwidth ``Bp`` and the FLL noise bandwidth ``Bf`` (Hz), and the
discriminator scales (``e_p``: 2^16 per cycle, ``e_f``: 2^16 per cycle per epoch):

.. list-table::
   :header-rows: 1

   * - coefficient
     - third-order PLL, second-order FLL assist
     - second-order PLL, first-order FLL assist
   * - natural frequencies
     - ``wp = Bp / 0.7845``, ``wf = Bf / 0.53``
     - ``wp = Bp / 0.53``, ``wf = 4 Bf``
   * - k = 1 (``e_p`` into A)
     - ``wp^3 T^2 * Sc / 2^16``
     - 0
   * - k = 2 (``e_f`` into A)
     - ``wf^2 T * Sc / 2^16``
     - 0
   * - k = 3 (``e_p`` into V)
     - ``1.1 wp^2 T * Sc / 2^16``
     - ``wp^2 T * Sc / 2^16``
   * - k = 4 (``e_f`` into V)
     - ``1.414 wf * Sc / 2^16``
     - ``wf * Sc / 2^16``
   * - k = 5 (``e_p`` to the output)
     - ``2.4 wp * Sc / 2^16``
     - ``1.414 wp * Sc / 2^16``

(``e_p`` units are ``2 pi / 2^16`` radians, ``e_f`` units ``2 pi / (2^16 T)`` rad/s, and an
NCO word moves by ``Sc / (2 pi)`` per rad/s; the coefficients above include those factors, and
1.1, 2.4, 1.414 are the thesis's ``a3``, ``b3`` and ``a2``). Example: ``fs`` = 4.092 Msps,
``T`` = 1 ms, ``Bp`` = 15 Hz third order: ``M_5 * 2^-S_5`` = 0.735, ``M_3 * 2^-S_3`` = 0.00644,
``M_1 * 2^-S_1`` = 1.12e-4. Code: with the code loop noise bandwidth ``Bc``,
the early-late spacing ``Dc`` in chips and the DLL slope ``g`` (chips of code error per unit of
``e_d``, about ``Dc / 2`` for a narrow spacing on a sharp correlation peak),
``k = 6: 4 Bc * g * Sc / 2^15`` (first order, gain ``4 Bn`` of section 3.5.1) and, for a
second-order DLL (``wc = Bc / 0.53``), ``k = 6: 1.414 wc * g * Sc / 2^15``,
``k = 7: wc^2 T * g * Sc / 2^15``. ``Sc`` here converts Hz (chips per second) to code-rate
units, ``2^32 / fs``.

NCO write-back
--------------

With the channel's host aiding words ``HC`` (carrier, signed 32-bit) and ``HK`` (code, signed
32-bit) and the carrier-to-code aiding ratio ``R`` (20-bit unsigned, units of 2^-24; 0 = no
carrier aiding):

* ``carr_new = sat_32(BC + HC + FC)``
* ``P = HC + FC`` (exact), ``KA = floor(P * R / 2^24)`` (carrier aiding of the code)
* ``code_new = min(max(BK + HK + FK + KA, 0), CodeRateMax)``

``R`` is the code chip rate over the carrier frequency of the signal: 1/1540 for GPS L1 C/A and
Galileo E1 (``R`` = 10,894), 1/115 for GPS L5 and Galileo E5a (``R`` = 145,888). The carrier
aiding follows equation (3.6) of the tracking-loop thesis: the code NCO moves with the
carrier's Doppler (filter output plus host aiding) scaled by the ratio; the base words already
hold the acquisition Doppler.

Update written
   Epoch e produces a loop update when ``enable = 1`` and ``flags.overrun = 0``:
   ``upd.chan = chan``, ``upd.gen = gen`` (the epoch's run generation, :doc:`../architecture`,
   "Run generation"), ``upd.target_epoch = epoch_idx + 2`` (modulo 2^32, the timing contract
   of :doc:`../architecture`), and

   * ``override = 0``: ``upd.code_rate = code_new``, ``upd.carr_rate = carr_new``;
   * ``override = 1``: ``upd.code_rate = OK``, ``upd.carr_rate = OC``, the host override
     words, replacing the loop outputs (the engine does not check ``OK`` against
     ``CodeRateMax``).

   With ``enable = 0`` no update is written (the channel runs on its host shadow) but the
   discriminators are still computed for the record.

State written
   After epoch e: ``A, V, C = A', V', C'``; ``BC, BK`` as used in the epoch (re-based at an
   initialization epoch); ``n = min(n + 1, 65535)`` (so 1 after an initialization epoch);
   the FLL reference as above; the state becomes valid.

Since every epoch with ``enable = 0`` or ``override = 1`` is an initialization epoch, enabling
the loop or releasing the override continues from the NCO words the channel last ran with,
without a jump. A host shadow commit on a running closed-loop channel re-bases the loop at the
epoch that ran with the committed words; the update computed from the epoch before it still
arrives and applies at the next boundary (one epoch on the old base, which the loop then pulls
back).

Pull-in profile
---------------

Each channel selects three coefficient sets ``set0``, ``set1``, ``set2`` and two epoch counts
``n1 <= n2`` (16 bits each). Epoch e uses, with ``n`` the epoch count before the epoch (0 at an
initialization epoch):

* ``set0`` while ``n < n1`` (pull-in: typically FLL only, wide),
* ``set1`` while ``n1 <= n < n2`` (FLL-assisted PLL, wide),
* ``set2`` from ``n >= n2`` on (PLL, narrow, with a weak FLL assist or none).

The filter state carries over when the set changes, so the frequency the FLL found is where the
PLL starts. ``n1 = n2 = 0`` uses ``set2`` from the first epoch. A change of a coefficient set
takes effect at once for every channel that uses it; program a set no channel uses, then move
channels to it.

Record fields
-------------

The engine passes the epoch unchanged as ``rec.epoch`` and sets ``rec.pll_disc = e_p``,
``rec.fll_disc = e_f``, ``rec.dll_disc = e_d`` (each sign-extended to 32 bits) and
``rec.band = epoch.band`` (the band the lane ran the channel on). ``rec.cn0`` and ``rec.lock``
are 0: the lock, C/N0 and bit-sync unit does not exist yet and will fill them
(:doc:`../known_issues`). All epochs of all lanes leave on the one ``rec_o`` stream.

Open-loop channels
   The engine does not see the channel configuration's ``loop_closed``. A channel that runs
   open loop (``loop_closed = 0``) has its loop parameter ``enable = 0``: each of its epochs
   still gets its record with the three discriminators computed, and no update is written
   (every such epoch is an initialization epoch). The host keeps ``enable`` equal to
   ``loop_closed``; an enabled loop on an open-loop channel would write updates the lane
   applies without the scheduler waiting for them.

.. _loop-params:

Per-channel parameters
----------------------

Programmed indirectly (like the channel commands of :doc:`../registers`): the host fills the
staging registers and writes ``LOOP_CMD``. Each field group below is one write group of the
WRITE command.

.. list-table::
   :header-rows: 1

   * - group
     - field
     - width
     - meaning
   * - 0 control
     - ``enable``
     - 1
     - write loop updates for the channel
   * -
     - ``override``
     - 1
     - updates carry the host override words instead of the loop outputs
   * -
     - ``pilot``
     - 1
     - 1: four-quadrant PLL and FLL (dataless component); 0: Costas (data)
   * -
     - ``band``
     - 1
     - the channel's band, kept for the host (written and read back); the records carry the
       epoch's own band
   * -
     - ``fe``, ``fp``, ``fl``
     - 3 each
     - early, prompt and late finger (below NF: a WRITE of the group with a finger at or above
       NF is refused)
   * - 1 profile
     - ``set0``, ``set1``, ``set2``
     - 3 each
     - coefficient sets of the pull-in profile
   * -
     - ``n1``, ``n2``
     - 16 each
     - epoch counts of the profile
   * -
     - ``R``
     - 20
     - carrier-to-code aiding ratio, units of 2^-24
   * - 2 aiding
     - ``HC``, ``HK``
     - 32 each
     - host carrier and code aiding words, signed NCO-word units
   * - 3 override
     - ``OC``, ``OK``
     - 32 each
     - host override carrier and code words

All parameters read as 0 after reset except the finger map (0, 1, 2) in the staging registers;
the parameter RAMs themselves are not reset, so the host writes every group of a channel before
enabling its loop. A flag per channel, cleared by reset, records a WRITE of the control group;
until then the channel counts as ``enable = 0`` and ``override = 0`` (its epochs get records
with discriminators from unknown finger and mode parameters, and no update).

.. _loop-state:

Per-channel state
-----------------

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - valid
     - 1
     - state written since reset or the last RESET command (flops)
   * - ``BC``, ``BK``
     - 32, 32
     - base carrier and code words (re-based at initialization epochs)
   * - ``A``, ``V``, ``C``
     - 44, 52, 52
     - filter state, 2^-20 NCO-word units
   * - ``n``
     - 16
     - epochs since the last initialization epoch, saturating
   * - ``Ir``, ``Qr``, ``er``, ``rv``
     - 16, 16, 8, 1
     - FLL reference prompt, its epoch index mod 256, reference flag

Register window (0x0A000 .. 0x0AFFF)
------------------------------------

The general rules of :doc:`../registers` apply: whole-word accesses only, SLVERR on an unmapped
offset, a write with a partial strobe or a write to an RO register (reads carry no strobe: the
register file forwards them with ``wstrb = 0``). Offsets are from 0x0A000.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x000
     - LOOP_CMD
     - CMD
     - [7:0] channel, [11:8] operation: 1 WRITE (the staging groups selected by [19:16] into
       the channel's parameters: bit 16 control, 17 profile, 18 aiding, 19 override), 2 READ
       (the channel's parameters into every staging register, its state into LOOP_RB), 3
       RESET (clear the state's valid flag: the next epoch is an initialization epoch). A
       write while busy, an unknown operation, a channel beyond num_channels, WRITE with
       no group, or WRITE of the control group with STG_CTRL's fe, fp or fl at or above NF is
       refused: status bit 1 is set and, when no command is running, bit 2 cleared; nothing
       else changes (a running command continues and sets done when it ends). An accepted
       command clears bits 1 and 2 and sets busy. Reads return 0.
   * - 0x004
     - LOOP_CMD_STATUS = 0
     - RO
     - [0] busy, [1] last command refused, [2] last command done
   * - 0x010
     - STG_CTRL = 0x00002100
     - RW
     - [0] enable, [1] override, [2] pilot, [3] band, [6:4] fe, [10:8] fp, [14:12] fl
   * - 0x014
     - STG_SETS = 0
     - RW
     - [2:0] set0, [6:4] set1, [10:8] set2
   * - 0x018
     - STG_PULLIN = 0
     - RW
     - [15:0] n1, [31:16] n2
   * - 0x01C
     - STG_RATIO = 0
     - RW
     - [19:0] R
   * - 0x020
     - STG_CARR_AID = 0
     - RW
     - HC
   * - 0x024
     - STG_CODE_AID = 0
     - RW
     - HK
   * - 0x028
     - STG_CARR_OVR = 0
     - RW
     - OC
   * - 0x02C
     - STG_CODE_OVR = 0
     - RW
     - OK
   * - 0x040 + 4k
     - LOOP_RB[k], k = 0..9 (= 0)
     - RO
     - after READ: RB0 [0] valid, [1] rv, [15:8] er, [31:16] n; RB1 BC; RB2 BK; RB3 V[31:0];
       RB4 [19:0] V[51:32]; RB5 A[31:0]; RB6 [11:0] A[43:32]; RB7 C[31:0]; RB8 [19:0]
       C[51:32]; RB9 [15:0] Ir, [31:16] Qr (higher bits sign-extended)
   * - 0x080
     - LOOP_EPOCHS = 0
     - RO
     - epochs processed since reset, saturating
   * - 0x084
     - LOOP_UPDATES = 0
     - RO
     - loop updates written since reset, saturating
   * - 0x100 + 0x20 s + 4k
     - COEF[s][k], s = 0..7, k = 0..6 (= 0)
     - RW
     - coefficient k+1 of set s: [15:0] mantissa ``M``, [21:16] shift ``S``

A write to a staging register while LOOP_CMD_STATUS.busy is set returns SLVERR and changes
nothing. Every command first lets the epochs in flight in the engine finish (new epochs wait
meanwhile), then acts in one cycle, so an epoch sees a channel's parameters and state entirely
before or entirely after a command. The command is done (busy clear) at most 52 cycles after
the write (the pipeline latency, one cycle to act and, for READ, one to load the staging and
readback registers). The coefficient registers are written at once, without a command.
Every access is answered one cycle after its request. Parameters are not tied to epoch
boundaries: an aiding change takes effect from the next epoch the engine processes after the
command, which, with epochs of 1 ms, is the epoch that closes after the command.

Microarchitecture
-----------------

One epoch enters the pipeline per cycle; every stage takes one epoch per cycle and never
stalls (fixed latency). Admission control makes the stall unnecessary:

Issue (``acg_loop_issue``)
   A lane's offered epoch is eligible when no epoch of the same channel is in flight (a flag
   per channel, set at issue and cleared when the epoch's state is written: the state RAM
   interlock), the record buffer has a free entry, the lane's update queue has a reserved
   free entry, and no register command is draining or acting. Among the eligible lanes a
   round-robin pointer picks one per cycle; the epoch is taken (``epoch_ready_o``), its whole
   ``epoch_out_t`` is written into the record buffer entry it reserves, and the loop fields
   enter the pipeline.

Pipeline
   The issued epoch is registered (cycle t+1: its whole ``epoch_out_t`` is written into its
   record-buffer entry and the channel's control parameters are read), then the early,
   prompt and late accumulators are selected and the initialization decided (t+2). The
   discriminator block (``acg_loop_disc``, from t+3) normalizes the prompt, reads the FLL
   reference (RAM, written back one cycle later), runs the PLL CORDIC, the cross/dot products
   and their normalization, the FLL CORDIC, the envelopes and the DLL divider in parallel
   paths of 24 stages (the FLL and DLL paths; the PLL result waits). The filter block
   (``acg_loop_filt``) reads the profile parameters and the filter state (RAMs) as the errors
   arrive, selects the coefficient set, forms the seven terms (a 16 x 16 multiply, then the
   scale shift), adds them into the state with one adder level per stage (the three-operand
   sums take two stages), writes the state back eleven cycles after the read, forms the
   carrier output, reads the aiding parameters, forms the NCO words (the carrier-aiding
   product as two 17 x 21 partial products, summed in the next stage), reads the override
   words and clamps or replaces the code word. Every stage of the engine holds at most one
   adder level or one multiplier level (a selection or a saturation by sign-bit comparison
   may follow it), for the core clock of the specification: the DLL forms both components'
   ``M - floor(M/8)`` beside the comparison, and the divider takes one quotient bit per
   stage. The result goes into the record buffer entry (the
   discriminator fields) and, when an update is written, into the lane's update queue. The
   epoch's run generation travels with the channel through the discriminator side fields and,
   beside the filter, through a delay line of the filter's latency (``u_gen_delay``) into
   ``upd.gen``; the record takes it from the stored ``epoch_out_t`` (record beat 3, bits
   [99:96], :doc:`../formats`).

Record buffer
   ``RecDepth`` entries, a 1R1W RAM of ``epoch_out_t`` (written at t+1) plus a small RAM of
   the three discriminator fields (written when the epoch leaves the filter); entries
   complete in order and are read out into a two-entry output FIFO
   in front of ``rec_o``. An entry is free again when it has been read out.

State RAMs (behind ``acg_ram_2p``, NC words each)
   control parameters (read at t+1), profile parameters and filter state (read at the
   filter's first stage, the state written 11 cycles later), aiding parameters (read at the
   filter's stage 13), override words (stage 17), FLL reference (read and written in the
   discriminator); one generate loop over the six RAMs in ``acg_loop``. The
   pipeline reads and writes them only for epochs in flight, which by the interlock belong to
   distinct channels, so no address is read and written in the same cycle by the pipeline
   (asserted). The register commands use the RAM ports only while the pipeline is empty.

Latency and throughput
   Pipeline latency from ``epoch_ready_o`` to the update at ``upd_o`` and the record entry:
   see the table below. With ``rec_ready_i`` high, the engine issues one epoch per cycle up to
   ``RecDepth`` in flight; record assembly then takes one record per ``4 + NF/2`` cycles while
   the epoch ring runs, which bounds the rate: with all 128 channels closing together the last
   update is written about ``128 * 8`` cycles plus the pipeline latency after the first epoch
   is offered, within the specification's 1,500 cycles. The unit test ``loop_latency`` (128
   channels closing together, one record taken every 8 cycles, updates taken at once)
   measured a worst case of 971 cycles from the common epoch close to the update's
   write-back. A record stream held off for longer than the record buffer covers delays the
   updates as well: the record-buffer entry of an epoch is reserved at its issue.

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - issue to discriminator inputs (issue register, control RAM read, finger selection)
     - 3
   * - discriminator inputs to outputs (all three paths aligned; FLL and DLL paths 24 each)
     - 24
   * - discriminator outputs to the NCO words (state write-back at 11)
     - 19
   * - issue to ``upd_valid_o`` and to the record entry's completion (empty update queue)
     - 47

Verification status
-------------------

The unit tests (``dv/tests/loop``, ``dv/tb/loop``, ``dv/model/tests/test_loop_*``) are written
from this page and the reference model, independently of the RTL; results are in
:doc:`../testplan` and :doc:`../known_issues`. Run on this version: ``make test
TESTS='loop_*'``: the 18 unit tests (random, saturation, back-pressure, readback, registers,
pull-in, reset under traffic and register commands under traffic in both configurations, the
scoreboard's self-check and the latency measurement) pass, with the model tests. Also run:
Verilator ``-Wall`` and slang ``-Wextra -Werror`` lint with ``acg_loop`` as top on both
configurations, Verible format and lint on the unit's files, and the Yosys elaboration of ``make
elab`` and of ``acg_loop`` as top (no latch, loop or multiple driver). Synthesis and timing of
the unit have not been run; the one-adder-per-stage rule above is a design rule, not a measured
result. After ``gen`` was added to the epoch and the update: the same lint and elaboration and
the 20 ``loop_*`` tests pass (the reference model's update carries the epoch's generation);
``loop_latency`` still measures worst 971 and median 467 core cycles.
