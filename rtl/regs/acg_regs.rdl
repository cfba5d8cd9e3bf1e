// Acadia-GNSS register map: the AXI4-Lite subordinate's 1 MiB window (doc/registers.rst and the
// register windows of the unit pages), one description for every configuration.
//
// The RTL decode is hand written; this description is what the C header, the register
// reference, the IP-XACT file and the testbench's register map are generated from (`make
// regs`, rtl/regs/gen_regs.py). The parameters are the configuration's counts (acg_pkg's
// acg_cfg_t); the generator elaborates the map once per shipped configuration.
//
// Access rules of every register (doc/registers.rst): whole-word accesses only (WSTRB = 0xF);
// a partial strobe, a misaligned or unmapped offset, an instance beyond the configuration and
// a write to a register with no software-writable field answer SLVERR and change nothing.
// Reserved bits read 0 and are ignored on write. sw = w fields read 0.

// ---- Properties of this description -------------------------------------------------------
// A nonzero value in this field starts an action (an enable, a command, a clear of counters)
// or is checked on write (a value outside the configuration is refused): a register walk
// writes 0 into it.
property acg_walk_zero {
  type = boolean;
  component = field;
};

// The register is a command: every write starts (or is refused as) an action. A register
// walk reads it (0) and does not write it.
property acg_command {
  type = boolean;
  component = reg;
};

// The register's value changes by itself while the block is idle (a free-running counter): a
// register walk checks its reserved bits only.
property acg_volatile {
  type = boolean;
  component = reg;
};

// ---- Encodings (acg_pkg, acg_lock_pkg, acg_acq_pkg, the unit pages) ------------------------
enum rf_fmt_e {
  RfFmt2Bit = 0 { desc = "2-bit sign/magnitude samples"; };
  RfFmt4Bit = 1 { desc = "4-bit sign/magnitude samples"; };
};

enum decim_e {
  Decim1 = 0 { desc = "filter bypassed"; };
  Decim2 = 1 { desc = "decimation by 2"; };
  Decim4 = 2 { desc = "decimation by 4 (81.84 to 20.46 Msps)"; };
  Decim5 = 3 { desc = "decimation by 5"; };
  Decim10 = 4 { desc = "decimation by 10 (81.84 to 8.184 Msps)"; };
  Decim20 = 5 { desc = "decimation by 20 (81.84 to 4.092 Msps)"; };
  Decim40 = 6 { desc = "decimation by 40 (81.84 to 2.046 Msps); code 7 is refused"; };
};

enum band_stop_e {
  BandStopNone = 0 { desc = "the band did not stop"; };
  BandStopDisable = 1 { desc = "BAND_CTRL.enable cleared"; };
  BandStopOverflow = 2 { desc = "a FIFO overflow of its port (BAND_STATUS bit 2)"; };
  BandStopPortReset = 3 { desc = "a reset of its port (BAND_STATUS bit 3)"; };
  BandStopQuiesce = 4 { desc = "an accepted Q-Channel quiesce (BAND_STATUS bit 4)"; };
};

enum chan_cmd_op_e {
  ChanCmdNone = 0 { desc = "refused (unknown operation)"; };
  ChanCmdStart = 1 {
    desc = "configuration, start values and staging shadow into the channel, then run";
  };
  ChanCmdStop = 2 { desc = "the channel stops at its current slot end and becomes idle"; };
  ChanCmdShadow = 3 {
    desc = "staging shadow into the host shadow, pending for the next boundary";
  };
  ChanCmdRead = 4 { desc = "status and context snapshot into READBACK"; };
  ChanCmdHandover = 5 { desc = "the acquisition unit's START; refused from the host as unknown"; };
};

enum chan_state_e {
  ChanIdle = 0 { desc = "stopped, configuration writable"; };
  ChanStarting = 1 { desc = "enabled, waiting for its first slot"; };
  ChanRunning = 2 { desc = "running"; };
  ChanOverrun = 3 { desc = "stopped: the writer lapped the channel's read pointer"; };
  ChanCfgError = 4 { desc = "refused at start: illegal configuration"; };
  ChanQuiesced = 5 { desc = "stopped by a quiesce (power control park stop)"; };
};

enum code_src_e {
  CodeSrcLfsr = 0 { desc = "dual-LFSR Gold generator"; };
  CodeSrcMemory = 1 { desc = "memory-code slot"; };
};

enum finger_weight_e {
  WeightZero = 0 { desc = "weight 0"; };
  WeightPlus1 = 1 { desc = "weight +1"; };
  WeightPlus2 = 2 { desc = "weight +2"; };
  WeightMinus2 = 6 { desc = "weight -2"; };
  WeightMinus1 = 7 { desc = "weight -1 (codes 3, 4 and 5 are refused)"; };
};

enum tap_spacing_e {
  TapSpacing1 = 0 { desc = "delay-line taps 1 sample apart"; };
  TapSpacing2 = 1 { desc = "delay-line taps 2 samples apart"; };
  TapSpacing3 = 2 { desc = "delay-line taps 3 samples apart"; };
  TapSpacing4 = 3 { desc = "delay-line taps 4 samples apart"; };
};

enum axi_resp_e {
  RespOkay = 0 { desc = "OKAY (no error logged)"; };
  RespExokay = 1 { desc = "EXOKAY (never logged)"; };
  RespSlverr = 2 { desc = "SLVERR"; };
  RespDecerr = 3 { desc = "DECERR"; };
};

enum loop_cmd_op_e {
  LoopCmdNone = 0 { desc = "refused (unknown operation)"; };
  LoopCmdWrite = 1 { desc = "the selected staging groups into the channel's parameters"; };
  LoopCmdRead = 2 { desc = "active parameters into the staging registers, state into LOOP_RB"; };
  LoopCmdReset = 3 { desc = "clear the state's valid flag (next epoch initializes)"; };
  LoopCmdReadPending = 4 { desc = "the pending groups into their staging registers"; };
};

enum loop_timing_e {
  LoopTimingNow = 0 { desc = "into the active set at once"; };
  LoopTimingCommit = 1 { desc = "pending until the channel's next host commit"; };
  LoopTimingEpoch = 2 { desc = "pending until the boundary of epoch STG_AT_EPOCH"; };
  LoopTimingBad = 3 { desc = "refused"; };
};

enum lock_cmd_op_e {
  LockCmdNone = 0 { desc = "refused (unknown operation)"; };
  LockCmdWrite = 1 { desc = "staging into the channel's parameters; state marked for restart"; };
  LockCmdRead = 2 { desc = "parameters into the staging registers, state into LOCK_RB"; };
  LockCmdReset = 3 { desc = "mark the channel's state for restart"; };
};

enum lock_mode_e {
  LockModeNone = 0 { desc = "no symbols"; };
  LockModeSearch = 1 { desc = "energy-search bit synchronization (GPS L1 C/A)"; };
  LockModeCode = 2 { desc = "boundary from the code structure (sym_ofs at epoch 0)"; };
  LockModeBad = 3 { desc = "refused by WRITE"; };
};

enum acq_status_e {
  AcqDone = 0 { desc = "no detection"; };
  AcqDetected = 1 { desc = "a detection in a job without handover"; };
  AcqHandedOver = 2 { desc = "confirmed and handed over"; };
  AcqNotConfirmed = 3 { desc = "the confirmation dwell did not confirm"; };
  AcqNoChannel = 4 { desc = "no free channel in the handover pool"; };
  AcqNoBoundary = 5 { desc = "no code-period start for the handover"; };
  AcqOverrun = 6 { desc = "a dwell's samples were overwritten"; };
  AcqBandStopped = 7 { desc = "the band stopped during a dwell"; };
  AcqStartInvalid = 8 { desc = "the start index is not in the buffer"; };
  AcqReadError = 9 { desc = "a descriptor or memory-code read returned an error"; };
  AcqHoCfgError = 10 { desc = "the scheduler put the handed-over channel in ChanCfgError"; };
  AcqBadRate = 16 { desc = "descriptor refused: rate 3"; };
  AcqBadMode = 17 { desc = "descriptor refused: groups or bypass with handover"; };
  AcqBadBand = 18 { desc = "descriptor refused: band beyond num_bands"; };
  AcqBadCount = 19 { desc = "descriptor refused: ncoh or ncnc 0"; };
  AcqBadRange = 20 { desc = "descriptor refused: phase_count 0 or above H"; };
  AcqBadCode = 21 { desc = "descriptor refused: a code description"; };
};

enum pwr_state_e {
  PwrRun = 0 { desc = "running"; };
  PwrDrain = 1 { desc = "draining: no new work, open work completing"; };
  PwrFlush = 2 { desc = "flushing the DMA"; };
  PwrStop = 3 { desc = "stopping the lanes"; };
  PwrStopped = 4 { desc = "quiesced (Q_STOPPED), or out of a reset with QREQn low"; };
  PwrDenied = 5 { desc = "the last request was denied"; };
};

enum pwr_deny_e {
  PwrDenyNone = 0 { desc = "no deny (0 after an accept)"; };
  PwrDenyRingError = 1 { desc = "a ring stopped on an error"; };
  PwrDenyRingFull = 2 {
    desc = "a running ring with no free slot while a record is offered at its input";
  };
  PwrDenyLimit = 3 { desc = "the drain limit was reached"; };
};

enum snap_mode_e {
  SnapModeAbsolute = 0 { desc = "the first sample is SNAP_START"; };
  SnapModeStrobe = 1 { desc = "the time-capture strobe of the band's port plus SNAP_OFFSET"; };
};

enum snap_status_e {
  SnapOk = 0 { desc = "every sample of the window delivered"; };
  SnapOverrun = 1 { desc = "samples overwritten before they were read"; };
  SnapBandStopped = 2 { desc = "the band stopped during the snapshot"; };
  SnapAborted = 3 { desc = "ended by ABORT"; };
  SnapRefusedOld = 4 { desc = "refused: the start is no longer in the buffer"; };
  SnapRefusedBefore = 5 { desc = "refused: the start is before the stream's first sample"; };
  SnapRefusedBand = 6 { desc = "refused: the band is not running"; };
  SnapRefusedLen = 7 { desc = "refused: the length is 0 or not a multiple of 8"; };
};

// ---- Field and register kinds --------------------------------------------------------------
field ro_f { sw = r; hw = w; };          // status or count written by the hardware
field const_f { sw = r; hw = na; };      // constant of the configuration
field rw_f { sw = rw; hw = r; };         // configuration
field rwh_f { sw = rw; hw = rw; };       // written by software, also changed by the hardware
field w1c_f { sw = rw; hw = w; onwrite = woclr; hwset; };  // sticky event, write one to clear
field wo_f { sw = w; hw = r; };          // write only: reads 0

reg cmd_status_r {
  desc = "Status of the last command: busy from an accepted command until it has taken
          effect; refused or done for the last command.";
  ro_f busy[0:0] = 0;
  ro_f refused[1:1] = 0;
  ro_f done[2:2] = 0;
};

reg addr_hi_ro_r {
  ro_f addr_hi[7:0] = 0;
};

// ---- 0x00000 Identification, configuration, interrupts ------------------------------------
addrmap acg_ident #(
  longint unsigned NUM_PORTS = 4,
  longint unsigned NUM_BANDS = 2,
  longint unsigned NUM_LANES = 2,
  longint unsigned NUM_FINGERS = 8,
  longint unsigned NUM_CHANNELS = 128,
  longint unsigned LANE_SAMPLES = 8,
  longint unsigned SBUF_COMP_BITS = 5,
  longint unsigned SBUF_WORDS_LOG2 = 13,
  longint unsigned MCODE_SLOTS = 16,
  longint unsigned NUM_PROFILES = 8,
  longint unsigned PORT_SAMPLE_BITS = 4
) {
  name = "Identification and interrupts";
  desc = "Identification, the configuration's counts, and the interrupt status, enable and
          raw event registers.";

  reg {
    name = "Identification";
    const_f id[31:0] = 0x41434730;
    id->desc = "ASCII \"ACG0\"";
  } ID @ 0x000;

  reg {
    name = "Version";
    const_f minor[15:0] = 0x0000;
    const_f major[31:16] = 0x0001;
  } VERSION @ 0x004;

  reg {
    name = "Configuration 0";
    const_f num_ports[7:0] = NUM_PORTS;
    const_f num_bands[15:8] = NUM_BANDS;
    const_f num_lanes[23:16] = NUM_LANES;
    const_f num_fingers[31:24] = NUM_FINGERS;
  } CFG0 @ 0x008;

  reg {
    name = "Configuration 1";
    const_f num_channels[15:0] = NUM_CHANNELS;
    const_f lane_samples[23:16] = LANE_SAMPLES;
    const_f sbuf_comp_bits[31:24] = SBUF_COMP_BITS;
  } CFG1 @ 0x00C;

  reg {
    name = "Configuration 2";
    const_f sbuf_words_log2[7:0] = SBUF_WORDS_LOG2;
    const_f mcode_slots[15:8] = MCODE_SLOTS;
    const_f num_profiles[23:16] = NUM_PROFILES;
    const_f port_sample_bits[31:24] = PORT_SAMPLE_BITS;
  } CFG2 @ 0x010;

  reg {
    name = "Interrupt status";
    desc = "IRQ_RAW AND IRQ_ENABLE; writing one clears the bit of IRQ_RAW (an event
            in the same cycle sets it anyway). irq_error_o is the OR of bits [7:0], irq_ring_o
            of bits [15:8], irq_job_done_o bit 16, irq_lock_o bit 24.";
    w1c_f fe_error[0:0] = 0;
    fe_error->desc = "FIFO overflow on any port";
    w1c_f chan_overrun[1:1] = 0;
    chan_overrun->desc = "a channel stopped on buffer overrun";
    w1c_f chan_cfg_error[2:2] = 0;
    chan_cfg_error->desc = "a channel configuration error";
    w1c_f dma_error[3:3] = 0;
    dma_error->desc = "a ring stopped on an AXI error, or a read burst answered with an error";
    w1c_f band_refused[4:4] = 0;
    band_refused->desc = "a band configuration was refused";
    w1c_f acq_error[5:5] = 0;
    acq_error->desc = "the acquisition queue stopped on a read error";
    w1c_f snap_error[6:6] = 0;
    snap_error->desc = "snapshot error (overrun, band stop or refusal)";
    w1c_f ring_epoch[8:8] = 0;
    ring_epoch->desc = "epoch ring threshold";
    w1c_f ring_corr_map[9:9] = 0;
    ring_corr_map->desc = "correlation-map ring threshold";
    w1c_f ring_snapshot[10:10] = 0;
    ring_snapshot->desc = "snapshot ring threshold";
    w1c_f job_done[16:16] = 0;
    job_done->desc = "an acquisition job-done record was sent";
    w1c_f lock_change[24:24] = 0;
    lock_change->desc = "lock change (the lock unit's LOCK_CHG)";
  } IRQ_STATUS @ 0x040;

  reg {
    name = "Interrupt enable";
    rw_f fe_error[0:0] = 0;
    fe_error->desc = "FIFO overflow on any port";
    rw_f chan_overrun[1:1] = 0;
    chan_overrun->desc = "a channel stopped on buffer overrun";
    rw_f chan_cfg_error[2:2] = 0;
    chan_cfg_error->desc = "a channel configuration error";
    rw_f dma_error[3:3] = 0;
    dma_error->desc = "a ring stopped on an AXI error, or a read burst answered with an error";
    rw_f band_refused[4:4] = 0;
    band_refused->desc = "a band configuration was refused";
    rw_f acq_error[5:5] = 0;
    acq_error->desc = "the acquisition queue stopped on a read error";
    rw_f snap_error[6:6] = 0;
    snap_error->desc = "snapshot error (overrun, band stop or refusal)";
    rw_f ring_epoch[8:8] = 0;
    ring_epoch->desc = "epoch ring threshold";
    rw_f ring_corr_map[9:9] = 0;
    ring_corr_map->desc = "correlation-map ring threshold";
    rw_f ring_snapshot[10:10] = 0;
    ring_snapshot->desc = "snapshot ring threshold";
    rw_f job_done[16:16] = 0;
    job_done->desc = "an acquisition job-done record was sent";
    rw_f lock_change[24:24] = 0;
    lock_change->desc = "lock change (the lock unit's LOCK_CHG)";
  } IRQ_ENABLE @ 0x044;

  reg {
    name = "Raw interrupt events";
    desc = "Every event since it was last cleared through IRQ_STATUS, before enabling.";
    ro_f fe_error[0:0] = 0;
    fe_error->desc = "FIFO overflow on any port";
    ro_f chan_overrun[1:1] = 0;
    chan_overrun->desc = "a channel stopped on buffer overrun";
    ro_f chan_cfg_error[2:2] = 0;
    chan_cfg_error->desc = "a channel configuration error";
    ro_f dma_error[3:3] = 0;
    dma_error->desc = "a ring stopped on an AXI error, or a read burst answered with an error";
    ro_f band_refused[4:4] = 0;
    band_refused->desc = "a band configuration was refused";
    ro_f acq_error[5:5] = 0;
    acq_error->desc = "the acquisition queue stopped on a read error";
    ro_f snap_error[6:6] = 0;
    snap_error->desc = "snapshot error (overrun, band stop or refusal)";
    ro_f ring_epoch[8:8] = 0;
    ring_epoch->desc = "epoch ring threshold";
    ro_f ring_corr_map[9:9] = 0;
    ring_corr_map->desc = "correlation-map ring threshold";
    ro_f ring_snapshot[10:10] = 0;
    ring_snapshot->desc = "snapshot ring threshold";
    ro_f job_done[16:16] = 0;
    job_done->desc = "an acquisition job-done record was sent";
    ro_f lock_change[24:24] = 0;
    lock_change->desc = "lock change (the lock unit's LOCK_CHG)";
  } IRQ_RAW @ 0x048;
};

// ---- 0x01000 Front-end ports ---------------------------------------------------------------
regfile acg_fe_port {
  name = "Front-end port";

  reg {
    name = "Front-end configuration";
    desc = "A configuration the band enable refuses (decimation code 7, histogram window code
            above 12) leaves the band stopped with BAND_STATUS bit 1 set.";
    rw_f fmt[0:0] = 0;
    fmt->encode = rf_fmt_e;
    rw_f decim[3:1] = 0;
    decim->encode = decim_e;
    rw_f shift[7:4] = 8;
    shift->desc = "output right shift of the filter (8 = unity gain)";
    rw_f blank_thr[11:8] = 0;
    blank_thr->desc = "blanking threshold (0 = off)";
    rw_f blank_win[19:12] = 0;
    blank_win->desc = "blanking window, samples";
    rw_f hist_win[23:20] = 0;
    hist_win->desc = "histogram window n: 2^(8+n) samples, n <= 12";
  } FE_CFG @ 0x00;

  reg {
    name = "Front-end status";
    ro_f running[0:0] = 0;
    w1c_f fifo_overflow[1:1] = 0;
    w1c_f time_captured[2:2] = 0;
    time_captured->desc = "a time-capture strobe was taken; writing one to bit 2 or 3 clears both";
    w1c_f capture_lost[3:3] = 0;
    capture_lost->desc = "a strobe came while a capture was held";
    rw_f hist_hold[4:4] = 0;
    hist_hold->desc = "hold the readable histogram bank";
  } FE_STATUS @ 0x04;

  reg {
    desc = "blanked samples since the band start, saturating";
    ro_f value[31:0];
  } BLANK_COUNT @ 0x08;
  reg {
    desc = "words dropped on FIFO overflow since reset, saturating";
    ro_f value[31:0] = 0;
  } DROP_COUNT @ 0x0C;
  reg {
    desc = "captured port count [31:0]; the read captures [47:32] for the HI read";
    ro_f value[31:0];
  } TIME_CAPTURE_LO @ 0x10;
  reg {
    desc = "captured port count [47:32] held by the last LO read";
    ro_f value[15:0] = 0;
  } TIME_CAPTURE_HI @ 0x14;
  reg {
    desc = "port count of band sample 0 [31:0]; the read captures [47:32]";
    ro_f value[31:0];
  } START_TAG_LO @ 0x18;
  reg {
    desc = "port count of band sample 0 [47:32] held by the last LO read";
    ro_f value[15:0] = 0;
  } START_TAG_HI @ 0x1C;
  reg {
    desc = "completed-window sequence number";
    ro_f value[31:0];
  } HIST_SEQ @ 0x20;
  reg {
    desc = "I count of bin k in the readable bank";
    ro_f value[31:0];
  } HIST_I[16] @ 0x40 += 4;
  reg {
    desc = "Q count of bin k in the readable bank";
    ro_f value[31:0];
  } HIST_Q[16] @ 0x80 += 4;
};

// ---- 0x02000 Bands -------------------------------------------------------------------------
regfile acg_band {
  name = "Band";

  reg {
    name = "Band control";
    desc = "Writing enable 0 -> 1 checks the configuration and starts the band or refuses;
            1 -> 0 stops it; rewriting while running changes nothing.";
    rwh_f enable[0:0] = 0;
    enable->acg_walk_zero = true;
    rw_f port[5:4] = 0;
    port->desc = "source port";
  } BAND_CTRL @ 0x00;

  reg {
    name = "Band status";
    desc = "The stop causes of band_stop_e that are kept: BandStopOverflow in bit 2,
            BandStopPortReset in bit 3, BandStopQuiesce in bit 4.";
    ro_f running[0:0] = 0;
    w1c_f cfg_refused[1:1] = 0;
    w1c_f overflow_stop[2:2] = 0;
    overflow_stop->desc = "stopped by a FIFO overflow (BandStopOverflow)";
    w1c_f port_reset_stop[3:3] = 0;
    port_reset_stop->desc = "stopped by a reset of its port (BandStopPortReset)";
    w1c_f quiesce_stop[4:4] = 0;
    quiesce_stop->desc = "stopped by an accepted quiesce (BandStopQuiesce)";
  } BAND_STATUS @ 0x04;

  reg {
    desc = "write index [31:0], samples; the read captures [47:32] for the HI read";
    ro_f value[31:0];
  } WR_IDX_LO @ 0x08;
  reg {
    desc = "write index [47:32] held by the last LO read";
    ro_f value[15:0] = 0;
  } WR_IDX_HI @ 0x0C;
};

// ---- 0x03000 Channel commands --------------------------------------------------------------
addrmap acg_chan #(longint unsigned NUM_CHANNELS = 128) {
  name = "Channel commands";
  desc = "Channels are programmed indirectly: the host fills the staging registers, then
          writes CHAN_CMD naming the channel. One command runs at a time.";

  reg {
    acg_command = true;
    name = "Channel command";
    desc = "Refused (CHAN_CMD_STATUS.refused, nothing changes): a write while busy, an unknown
            operation, a channel beyond num_channels, START on a channel that is not idle,
            overrun or in configuration error, SHADOW on a channel not running or starting.";
    wo_f channel[7:0];
    wo_f op[11:8];
    op->encode = chan_cmd_op_e;
  } CHAN_CMD @ 0x000;

  cmd_status_r CHAN_CMD_STATUS @ 0x004;

  reg {
    name = "Staging configuration 0";
    rw_f code_len[13:0] = 0;
    rw_f lfsr_a_len[17:14] = 0;
    rw_f lfsr_b_len[21:18] = 0;
    rw_f boc_en[22:22] = 0;
    rw_f loop_closed[23:23] = 0;
    rw_f epoch_periods[31:24] = 0;
  } STG_CFG0 @ 0x010;

  reg {
    name = "Staging configuration 1";
    rw_f lfsr_a_taps[13:0] = 0;
    rw_f lfsr_a_init[27:14] = 0;
  } STG_CFG1 @ 0x014;

  reg {
    name = "Staging configuration 2";
    rw_f lfsr_b_taps[13:0] = 0;
    rw_f lfsr_b_init[27:14] = 0;
  } STG_CFG2 @ 0x018;

  reg {
    name = "Staging configuration 3";
    rw_f lfsr_a_short[13:0] = 0;
    rw_f sec_len[21:14] = 0;
    rw_f band[22:22] = 0;
    rw_f code_src[23:23] = 0;
    code_src->encode = code_src_e;
    rw_f mcode_slot[28:24] = 0;
  } STG_CFG3 @ 0x01C;

  reg {
    desc = "sec_code[31:0]";
    rw_f value[31:0] = 0;
  } STG_CFG4 @ 0x020;
  reg {
    desc = "sec_code[63:32]";
    rw_f value[31:0] = 0;
  } STG_CFG5 @ 0x024;
  reg {
    desc = "sec_code[95:64]";
    rw_f value[31:0] = 0;
  } STG_CFG6 @ 0x028;
  reg {
    desc = "sec_code[127:96]";
    rw_f value[31:0] = 0;
  } STG_CFG7 @ 0x02C;

  reg {
    desc = "start_idx[31:0]";
    rw_f value[31:0] = 0;
  } STG_START0 @ 0x040;
  reg {
    desc = "start_idx[47:32]";
    rw_f start_idx_hi[15:0] = 0;
  } STG_START1 @ 0x044;
  reg {
    rw_f code_chip[13:0] = 0;
    rw_f sec_idx[20:14] = 0;
    rw_f period_idx[28:21] = 0;
  } STG_START2 @ 0x048;
  reg {
    desc = "code_frac";
    rw_f value[31:0] = 0;
  } STG_START3 @ 0x04C;
  reg {
    desc = "carr_phase";
    rw_f value[31:0] = 0;
  } STG_START4 @ 0x050;

  reg {
    desc = "code_rate, chips per sample x 2^32";
    rw_f value[31:0] = 0;
  } STG_SHADOW0 @ 0x060;
  reg {
    desc = "carr_rate, cycles per sample x 2^32 (signed)";
    rw_f value[31:0] = 0;
  } STG_SHADOW1 @ 0x064;
  reg {
    rw_f profile[2:0] = 0;
    rw_f tap_spacing[5:4] = 0;
    tap_spacing->encode = tap_spacing_e;
  } STG_SHADOW2 @ 0x068;

  reg {
    name = "Read-back 0";
    ro_f state[2:0];
    state->encode = chan_state_e;
  } READBACK0 @ 0x080;
  reg {
    desc = "epoch index of the open epoch";
    ro_f value[31:0];
  } READBACK1 @ 0x084;
  reg {
    desc = "next read index [31:0]";
    ro_f value[31:0];
  } READBACK2 @ 0x088;
  reg {
    ro_f next_rd_idx_hi[15:0];
  } READBACK3 @ 0x08C;
  reg {
    ro_f code_chip[13:0];
  } READBACK4 @ 0x090;
  reg {
    desc = "code fraction";
    ro_f value[31:0];
  } READBACK5 @ 0x094;
  reg {
    desc = "carrier phase";
    ro_f value[31:0];
  } READBACK6 @ 0x098;
  reg {
    desc = "code rate";
    ro_f value[31:0];
  } READBACK7 @ 0x09C;
  reg {
    desc = "carrier rate";
    ro_f value[31:0];
  } READBACK8 @ 0x0A0;
  reg {
    desc = "late-update count";
    ro_f value[31:0];
  } READBACK9 @ 0x0A4;

  reg {
    name = "Channel states";
    desc = "State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].";
    ro_f ch0[3:0] = 0;
    ro_f ch1[7:4] = 0;
    ro_f ch2[11:8] = 0;
    ro_f ch3[15:12] = 0;
    ro_f ch4[19:16] = 0;
    ro_f ch5[23:20] = 0;
    ro_f ch6[27:24] = 0;
    ro_f ch7[31:28] = 0;
    ch0->encode = chan_state_e;
    ch1->encode = chan_state_e;
    ch2->encode = chan_state_e;
    ch3->encode = chan_state_e;
    ch4->encode = chan_state_e;
    ch5->encode = chan_state_e;
    ch6->encode = chan_state_e;
    ch7->encode = chan_state_e;
  } CHAN_STATE[NUM_CHANNELS / 8] @ 0x100 += 4;
};

// ---- 0x04000 Finger profiles ---------------------------------------------------------------
regfile acg_finger {
  name = "Finger function";
  desc = "A write that leaves a weight code outside finger_weight_e or more than four nonzero
          weights in the finger is refused (SLVERR).";
  reg {
    name = "Taps 0 to 9";
    rw_f tap0[2:0] = 0;
    rw_f tap1[5:3] = 0;
    rw_f tap2[8:6] = 0;
    rw_f tap3[11:9] = 0;
    rw_f tap4[14:12] = 0;
    rw_f tap5[17:15] = 0;
    rw_f tap6[20:18] = 0;
    rw_f tap7[23:21] = 0;
    rw_f tap8[26:24] = 0;
    rw_f tap9[29:27] = 0;
    tap0->encode = finger_weight_e;
    tap1->encode = finger_weight_e;
    tap2->encode = finger_weight_e;
    tap3->encode = finger_weight_e;
    tap4->encode = finger_weight_e;
    tap5->encode = finger_weight_e;
    tap6->encode = finger_weight_e;
    tap7->encode = finger_weight_e;
    tap8->encode = finger_weight_e;
    tap9->encode = finger_weight_e;
    tap0->acg_walk_zero = true;
    tap1->acg_walk_zero = true;
    tap2->acg_walk_zero = true;
    tap3->acg_walk_zero = true;
    tap4->acg_walk_zero = true;
    tap5->acg_walk_zero = true;
    tap6->acg_walk_zero = true;
    tap7->acg_walk_zero = true;
    tap8->acg_walk_zero = true;
    tap9->acg_walk_zero = true;
  } PROFILE_LO @ 0x0;
  reg {
    name = "Taps 10 to 15";
    rw_f tap10[2:0] = 0;
    rw_f tap11[5:3] = 0;
    rw_f tap12[8:6] = 0;
    rw_f tap13[11:9] = 0;
    rw_f tap14[14:12] = 0;
    rw_f tap15[17:15] = 0;
    tap10->encode = finger_weight_e;
    tap11->encode = finger_weight_e;
    tap12->encode = finger_weight_e;
    tap13->encode = finger_weight_e;
    tap14->encode = finger_weight_e;
    tap15->encode = finger_weight_e;
    tap10->acg_walk_zero = true;
    tap11->acg_walk_zero = true;
    tap12->acg_walk_zero = true;
    tap13->acg_walk_zero = true;
    tap14->acg_walk_zero = true;
    tap15->acg_walk_zero = true;
  } PROFILE_HI @ 0x4;
};

regfile acg_profile #(longint unsigned NUM_FINGERS = 8) {
  name = "Finger profile";
  acg_finger FINGER[NUM_FINGERS] @ 0x0 += 8;
};

// ---- 0x05000 Memory codes ------------------------------------------------------------------
addrmap acg_mcode {
  name = "Memory codes";
  reg {
    name = "Memory-code address";
    rwh_f word[6:0] = 0;
    word->desc = "word of 32 chips in the slot";
    rw_f slot[12:8] = 0;
    slot->desc = "slot below mcode_slots (a larger one is refused)";
    slot->acg_walk_zero = true;
  } MCODE_ADDR @ 0x000;
  reg {
    acg_command = true;
    name = "Memory-code data";
    desc = "32 chips (bit i = chip 32 word + i, 1 = minus) into every lane's copy;
            MCODE_ADDR.word then increments, wrapping within the slot.";
    wo_f chips[31:0];
  } MCODE_DATA @ 0x004;
};

// ---- 0x06000 Scheduler and performance -----------------------------------------------------
addrmap acg_perf #(longint unsigned NUM_LANES = 2) {
  name = "Scheduler and performance";
  reg {
    name = "Performance control";
    rw_f enable[0:0] = 0;
    enable->desc = "counting enable";
    enable->acg_walk_zero = true;
    wo_f clear[1:1];
    clear->desc = "writing 1 clears every counter";
    clear->acg_walk_zero = true;
  } PERF_CTRL @ 0x000;
  reg {
    desc = "core cycles counted, saturating";
    ro_f value[31:0];
  } PERF_CYCLES @ 0x004;
  reg {
    desc = "cycles lane l had a channel in its arithmetic stages, saturating";
    ro_f value[31:0];
  } LANE_BUSY[NUM_LANES] @ 0x010 += 4;
  reg {
    desc = "slots granted on lane l, saturating";
    ro_f value[31:0];
  } LANE_SLOTS[NUM_LANES] @ 0x020 += 4;
  reg {
    desc = "cycles lane l was busy in the last completed window of 65,536 core cycles
            (0 .. 65,536; load in % = value / 655.36); measured from reset, independent of
            PERF_CTRL";
    ro_f value[16:0];
  } LANE_LOAD[NUM_LANES] @ 0x030 += 4;
};

// ---- 0x07000 Power control (decoded by power control) --------------------------------------
regfile acg_pwr_gated {
  name = "Gated-cycle counter";
  reg {
    acg_volatile = true;
    desc = "core cycles with the lane's clock gated since the last clear [31:0]; the read
            captures [47:32]";
    ro_f value[31:0];
  } LO @ 0x0;
  reg {
    desc = "[47:32] held by the last LO read";
    ro_f value[15:0];
  } HI @ 0x4;
};

addrmap acg_pwr #(
  longint unsigned NUM_BANDS = 2,
  longint unsigned NUM_LANES = 2,
  longint unsigned QSTOP_WORDS = 4,
  longint unsigned QSTOP_BITS = 32
) {
  name = "Power control";
  desc = "Q-Channel drain, clock-gate enables, gated-cycle counters.";

  reg {
    acg_command = true;
    name = "Power control";
    wo_f clear[0:0];
    clear->desc = "writing 1 clears every gated-cycle counter and PWR_CYCLES";
  } PWR_CTRL @ 0x000;

  reg {
    name = "Power status";
    ro_f state[2:0];
    state->encode = pwr_state_e;
    state->desc = "from the QREQn level at reset: PwrRun with QREQn high, PwrStopped with it low";
    ro_f draining[3:3];
    ro_f deny_reason[5:4];
    deny_reason->encode = pwr_deny_e;
    ro_f acq_drained[8:8];
    ro_f lanes_parked[9:9];
    ro_f lock_loop_idle[10:10];
    ro_f dma_drained[11:11];
    ro_f dma_drain_blocked[12:12];
    ro_f snap_idle[13:13];
    w1c_f accepted[16:16] = 0;
    accepted->desc = "a request was accepted";
    w1c_f denied[17:17] = 0;
    denied->desc = "a request was denied";
  } PWR_STATUS @ 0x004;

  reg {
    rw_f limit[31:0] = 0x0009C000;
    limit->desc = "drain bound in core cycles, taken at each request";
  } PWR_DRAIN_LIMIT @ 0x008;
  reg {
    desc = "core cycles of the last drain, from its start to its accept or deny (saturating)";
    ro_f value[31:0] = 0;
  } PWR_DRAIN_CYCLES @ 0x00C;
  reg {
    name = "Clock-gate enables";
    desc = "Hardware clock gating allowed; bits of absent bands or lanes read 0.";
    rw_f sbuf0[0:0] = 0;
    rw_f sbuf1[1:1] = 0;
    sbuf1->ispresent = NUM_BANDS > 1;
    rw_f acq[2:2] = 0;
    rw_f loop_lock[3:3] = 0;
    rw_f dma[4:4] = 0;
    rw_f lane0[8:8] = 0;
    rw_f lane1[9:9] = 0;
    lane1->ispresent = NUM_LANES > 1;
    sbuf0->acg_walk_zero = true;
    sbuf1->acg_walk_zero = true;
    acq->acg_walk_zero = true;
    loop_lock->acg_walk_zero = true;
    dma->acg_walk_zero = true;
    lane0->acg_walk_zero = true;
    lane1->acg_walk_zero = true;
  } PWR_CG_EN @ 0x010;
  reg {
    acg_volatile = true;
    desc = "core cycles since the last clear [31:0]; the read captures [47:32]";
    ro_f value[31:0];
  } PWR_CYCLES_LO @ 0x020;
  reg {
    acg_volatile = true;
    desc = "[47:32] held by the last LO read";
    ro_f value[15:0];
  } PWR_CYCLES_HI @ 0x024;
  acg_pwr_gated PWR_GATED[NUM_LANES] @ 0x040 += 8;
  reg {
    w1c_f chan[QSTOP_BITS] = 0;
    chan->desc = "bit j: channel 32w + j was stopped by an accepted quiesce";
  } PWR_QSTOP[QSTOP_WORDS] @ 0x100 += 4;
};

// ---- 0x08000 Results DMA rings (decoded by the results DMA) --------------------------------
regfile acg_ring {
  name = "DMA ring";
  reg {
    rw_f base_lo[31:0] = 0;
    base_lo->desc = "base address [31:0]; bits [11:0] must be 0 when the ring is enabled";
  } RING_BASE_LO @ 0x00;
  reg {
    rw_f base_hi[7:0] = 0;
    base_hi->desc = "base address [39:32]";
    rw_f zero[31:8] = 0;
    zero->desc = "must be 0 when the ring is enabled (the enable is refused otherwise)";
  } RING_BASE_HI @ 0x04;
  reg {
    rwh_f enable[0:0] = 0;
    enable->desc = "enable (reads 1 while the ring runs)";
    enable->acg_walk_zero = true;
    rwh_f size[12:8] = 0;
    size->desc = "log2 of the slot count, 1..16 (a write while the ring runs keeps it)";
    rwh_f coalesce[31:16] = 0;
    coalesce->desc = "a threshold event for every this many records exposed (0 counts as 1)";
  } RING_CTRL @ 0x08;
  reg {
    desc = "coalescing timeout in core cycles (0 = off)";
    rw_f value[31:0] = 0;
  } RING_TIMEOUT @ 0x0C;
  reg {
    desc = "hardware write index: records written and acknowledged since the enable";
    ro_f value[31:0] = 0;
  } RING_WR @ 0x10;
  reg {
    desc = "host read index (0 from an accepted enable); while the ring runs a write outside
            RING_WR - 2^size .. RING_WR answers SLVERR";
    rwh_f value[31:0] = 0;
    value->acg_walk_zero = true;
  } RING_RD @ 0x14;
  reg {
    ro_f running[0:0] = 0;
    w1c_f err_stop[1:1] = 0;
    err_stop->desc = "stopped on an AXI error";
    w1c_f refused[2:2] = 0;
    refused->desc = "enable refused";
    ro_f full[3:3] = 0;
    full->desc = "RING_WR - RING_RD = 2^size";
  } RING_STATUS @ 0x18;
  reg {
    desc = "address [31:0] of the first beat of the burst that returned the error";
    ro_f value[31:0] = 0;
  } RING_ERR_ADDR_LO @ 0x1C;
  addr_hi_ro_r RING_ERR_ADDR_HI @ 0x20;
  reg {
    ro_f resp[1:0] = 0;
    resp->encode = axi_resp_e;
    ro_f logged[8:8] = 0;
  } RING_ERR_RESP @ 0x24;
  reg {
    desc = "records dropped, saturating; kept across enables, cleared by reset";
    ro_f value[31:0] = 0;
  } RING_DROPPED @ 0x28;
};

addrmap acg_dma {
  name = "Results DMA";
  desc = "Ring r = 0 epoch records, 1 correlation maps, 2 snapshots (AXI ID r). Decoded by the
          results DMA.";
  acg_ring RING[3] @ 0x000 += 0x40;

  reg {
    desc = "address [31:0] of the first beat of the logged read burst";
    ro_f value[31:0] = 0;
  } RD_ERR_ADDR_LO @ 0x100;
  addr_hi_ro_r RD_ERR_ADDR_HI @ 0x104;
  reg {
    ro_f resp[1:0] = 0;
    resp->encode = axi_resp_e;
    w1c_f logged[8:8] = 0;
    logged->desc = "a failing read burst was logged; the first one while 0 is logged";
  } RD_ERR_RESP @ 0x108;
  reg {
    desc = "failing read bursts since reset, saturating";
    ro_f value[31:0] = 0;
  } RD_ERR_COUNT @ 0x10C;
};

// ---- 0x0A000 Tracking-loop engine (decoded by the loop engine) -----------------------------
regfile acg_coef_set {
  name = "Coefficient set";
  reg {
    desc = "coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7";
    rw_f mant[15:0] = 0;
    mant->desc = "mantissa M (the coefficient is M x 2^-S)";
    rw_f shift[21:16] = 0;
    shift->desc = "shift S";
  } COEF[10] @ 0x00 += 4;
  reg {
    rw_f fll_wide[0:0] = 0;
    fll_wide->desc = "four-quadrant FLL with the consecutive-quarter rule";
    rw_f coh_sym[1:1] = 0;
    coh_sym->desc = "coherent integration over the lock unit's symbols";
  } SET_MODE @ 0x28;
};

addrmap acg_loop #(longint unsigned LOOP_SETS = 8) {
  name = "Tracking-loop engine";
  desc = "Per-channel loop parameters through staging registers and LOOP_CMD; a staging write
          while LOOP_CMD_STATUS.busy is set answers SLVERR. Coefficient sets are written
          directly.";

  reg {
    acg_command = true;
    name = "Loop command";
    wo_f channel[7:0];
    wo_f op[11:8];
    op->encode = loop_cmd_op_e;
    wo_f grp_ctrl[16:16];
    grp_ctrl->desc = "WRITE: the control group (STG_CTRL)";
    wo_f grp_prof[17:17];
    grp_prof->desc = "WRITE: the profile group (STG_SETS, STG_RATIO)";
    wo_f grp_aid[18:18];
    grp_aid->desc = "WRITE: the aiding group (STG_CARR_AID, STG_CODE_AID)";
    wo_f grp_ovr[19:19];
    grp_ovr->desc = "WRITE: the override group (STG_CARR_OVR, STG_CODE_OVR)";
    wo_f timing[21:20];
    timing->encode = loop_timing_e;
  } LOOP_CMD @ 0x000;

  cmd_status_r LOOP_CMD_STATUS @ 0x004;

  reg {
    rwh_f enable[0:0] = 0;
    rwh_f override[1:1] = 0;
    rwh_f pilot[2:2] = 0;
    pilot->desc = "1: four-quadrant PLL and FLL; 0: Costas";
    rwh_f band[3:3] = 0;
    rwh_f fe[6:4] = 0;
    fe->desc = "early finger";
    rwh_f fp[10:8] = 1;
    fp->desc = "prompt finger";
    rwh_f fl[14:12] = 2;
    fl->desc = "late finger";
    rwh_f lock_sel[16:16] = 0;
    lock_sel->desc = "0: the profile follows the pessimistic phase lock; 1: the optimistic one";
  } STG_CTRL @ 0x010;
  reg {
    rwh_f set_pull[2:0] = 0;
    rwh_f set_track[6:4] = 0;
    rwh_f set_long[10:8] = 0;
  } STG_SETS @ 0x014;
  reg {
    rwh_f ratio[19:0] = 0;
    ratio->desc = "carrier-to-code aiding ratio R, signed, units of 2^-24";
  } STG_RATIO @ 0x01C;
  reg {
    desc = "host carrier aiding word HC, signed";
    rwh_f value[31:0] = 0;
  } STG_CARR_AID @ 0x020;
  reg {
    desc = "host code aiding word HK, signed";
    rwh_f value[31:0] = 0;
  } STG_CODE_AID @ 0x024;
  reg {
    desc = "host override carrier word OC";
    rwh_f value[31:0] = 0;
  } STG_CARR_OVR @ 0x028;
  reg {
    desc = "host override code word OK";
    rwh_f value[31:0] = 0;
  } STG_CODE_OVR @ 0x02C;
  reg {
    desc = "epoch index E of a WRITE with timing 2";
    rwh_f value[31:0] = 0;
  } STG_AT_EPOCH @ 0x030;

  reg {
    desc = "after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
            prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
            BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
            RB14/RB15 s";
    ro_f value[31:0] = 0;
  } LOOP_RB[16] @ 0x040 += 4;
  reg {
    desc = "epochs processed since reset, saturating";
    ro_f value[31:0] = 0;
  } LOOP_EPOCHS @ 0x080;
  reg {
    desc = "loop updates written since reset, saturating";
    ro_f value[31:0] = 0;
  } LOOP_UPDATES @ 0x084;
  reg {
    desc = "pending parameter sets applied since reset, saturating";
    ro_f value[31:0] = 0;
  } LOOP_SWITCHES @ 0x088;

  acg_coef_set SET[LOOP_SETS] @ 0x100 += 0x40;
};

// ---- 0x0B000 Lock, C/N0 and bit-sync unit (decoded by the lock unit) -----------------------
addrmap acg_lock #(
  longint unsigned NUM_CHANNELS = 128,
  longint unsigned CHG_WORDS = 4,
  longint unsigned CHG_BITS = 32
) {
  name = "Lock, C/N0 and bit sync";
  desc = "Per-channel parameters through staging registers and LOCK_CMD; a staging write while
          LOCK_CMD_STATUS.busy is set answers SLVERR. The global parameters take effect in the
          cycle after the write.";

  reg {
    acg_command = true;
    name = "Lock command";
    wo_f channel[7:0];
    wo_f op[11:8];
    op->encode = lock_cmd_op_e;
  } LOCK_CMD @ 0x000;

  cmd_status_r LOCK_CMD_STATUS @ 0x004;

  reg {
    rwh_f enable[0:0] = 0;
    rwh_f fl_en[1:1] = 0;
    fl_en->desc = "false-frequency-lock detection";
    rwh_f fl_auto[2:2] = 0;
    fl_auto->desc = "apply the false-lock correction";
    rwh_f mode[5:4] = 0;
    mode->encode = lock_mode_e;
    rwh_f fp[10:8] = 1;
    fp->desc = "prompt finger";
    rwh_f ps[20:16] = 0;
  } STG_CTRL @ 0x010;
  reg {
    rwh_f win[4:0] = 20;
    win->desc = "C/N0 window M, 2..20";
    rwh_f sym_len[12:8] = 20;
    sym_len->desc = "symbol length L in epochs, 1..20";
    rwh_f sym_ofs[20:16] = 0;
    sym_ofs->desc = "symbol offset, below sym_len";
  } STG_SYM @ 0x014;
  reg {
    rwh_f cn0_ofs[15:0] = 0x1E00;
  } STG_CN0 @ 0x018;
  reg {
    desc = "corr (signed)";
    rwh_f value[31:0] = 0;
  } STG_CORR @ 0x01C;

  reg {
    desc = "after READ: RB0 [7:0] status, [31:16] cn0; RB1 F; RB2 [15:0] pc, [31:16] oc;
            RB3 [4:0] next bin index, [12:8] edge, [20:16] cand, [31:24] stab";
    ro_f value[31:0] = 0;
  } LOCK_RB[4] @ 0x040 += 4;

  reg {
    rw_f k1[15:0] = 0x0653;
    k1->desc = "k1 x 2^16 (0.0247)";
  } LOCK_K1 @ 0x080;
  reg {
    rw_f k2[15:0] = 0xAA7F;
    k2->desc = "k2 x 2^16 (0.666)";
  } LOCK_K2 @ 0x084;
  reg {
    rw_f lp[15:0] = 50;
    lp->desc = "pessimistic lock count LP";
    rw_f lo[31:16] = 240;
    lo->desc = "optimistic lock count LO";
  } LOCK_CNT @ 0x088;
  reg {
    rw_f a[2:0] = 3;
    a->desc = "C/N0 smoothing shift";
    rw_f cn0_min[15:8] = 4;
  } CN0_CFG @ 0x08C;
  reg {
    rw_f thr[15:0] = 0x1900;
    thr->desc = "code-lock threshold, dB-Hz x 2^8";
  } CL_THR @ 0x090;
  reg {
    rw_f bs[3:0] = 6;
    rw_f cm[7:4] = 5;
    rw_f nconf[15:8] = 0x32;
  } BSYNC_CFG @ 0x094;
  reg {
    rw_f nfl[7:0] = 0x32;
    rw_f fs[11:8] = 4;
  } FLOCK_CFG @ 0x098;
  reg {
    rw_f mask[5:0] = 0x37;
    mask->desc = "status bits whose change sets LOCK_CHG";
  } LOCK_IRQ_MASK @ 0x09C;
  reg {
    desc = "epochs taken since reset, saturating";
    ro_f value[31:0] = 0;
  } LOCK_EPOCHS @ 0x0A0;

  reg {
    desc = "Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].";
    ro_f ch0_opt_lock[0:0] = 0;
    ro_f ch0_pess_lock[1:1] = 0;
    ro_f ch0_code_lock[2:2] = 0;
    ro_f ch0_cn0_valid[3:3] = 0;
    ro_f ch0_bit_sync[4:4] = 0;
    ro_f ch0_false_lock[5:5] = 0;
    ro_f ch1_opt_lock[8:8] = 0;
    ro_f ch1_pess_lock[9:9] = 0;
    ro_f ch1_code_lock[10:10] = 0;
    ro_f ch1_cn0_valid[11:11] = 0;
    ro_f ch1_bit_sync[12:12] = 0;
    ro_f ch1_false_lock[13:13] = 0;
    ro_f ch2_opt_lock[16:16] = 0;
    ro_f ch2_pess_lock[17:17] = 0;
    ro_f ch2_code_lock[18:18] = 0;
    ro_f ch2_cn0_valid[19:19] = 0;
    ro_f ch2_bit_sync[20:20] = 0;
    ro_f ch2_false_lock[21:21] = 0;
    ro_f ch3_opt_lock[24:24] = 0;
    ro_f ch3_pess_lock[25:25] = 0;
    ro_f ch3_code_lock[26:26] = 0;
    ro_f ch3_cn0_valid[27:27] = 0;
    ro_f ch3_bit_sync[28:28] = 0;
    ro_f ch3_false_lock[29:29] = 0;
  } LOCK_STAT[NUM_CHANNELS / 4] @ 0x100 += 4;

  reg {
    w1c_f chg[CHG_BITS] = 0;
    chg->desc = "bit i: the status of channel 32w + i changed (bits of channels beyond NC read
                 0)";
  } LOCK_CHG[CHG_WORDS] @ 0x200 += 4;
  reg {
    rw_f ien[CHG_BITS] = 0;
    ien->desc = "bit i: a change of channel 32w + i raises the lock-change event (bits of
                 channels beyond NC read 0 and are ignored on write)";
  } LOCK_IEN[CHG_WORDS] @ 0x280 += 4;
};

// ---- 0x0C000 Acquisition (decoded by the acquisition unit) ---------------------------------
regfile acg_ho_template {
  name = "Handover template";
  reg {
    rw_f epoch_periods[7:0] = 0;
    rw_f loop_closed[8:8] = 0;
    rw_f profile[11:9] = 0;
    rw_f tap_spacing[13:12] = 0;
    tap_spacing->encode = tap_spacing_e;
    rw_f sec_len[21:14] = 0;
  } T0 @ 0x00;
  reg {
    desc = "T1..T4: sec_code[31:0] .. sec_code[127:96]";
    rw_f value[31:0] = 0;
  } SEC_CODE[4] @ 0x04 += 4;
};

addrmap acg_acq #(
  longint unsigned POOL_WORDS = 4,
  longint unsigned POOL_BITS = 32,
  longint unsigned GC_SECTIONS = 16,
  longint unsigned GC_TAPS_LOG2 = 7,
  longint unsigned DOPPLER_BINS = 8,
  longint unsigned GC_CODES_MAX = 4
) {
  name = "Acquisition";
  desc = "Job queue (a descriptor ring in system memory), handover pool and templates,
          counters.";

  reg {
    rwh_f enable[0:0] = 0;
    enable->desc = "writing 1 while disabled checks ACQ_BASE and ACQ_SIZE and starts the queue";
    enable->acg_walk_zero = true;
  } ACQ_CTRL @ 0x000;
  reg {
    ro_f running[0:0] = 0;
    w1c_f read_error[1:1] = 0;
    read_error->desc = "stopped on a read error";
    w1c_f refused[2:2] = 0;
    refused->desc = "enable refused";
    ro_f idle[3:3] = 1;
    idle->desc = "no descriptor queued, no job prepared or running, no record waiting";
  } ACQ_STATUS @ 0x004;
  reg {
    rw_f base_lo[31:0] = 0;
    base_lo->desc = "descriptor ring base [31:0] ([11:0] must be 0)";
  } ACQ_BASE_LO @ 0x008;
  reg {
    rw_f base_hi[7:0] = 0;
    base_hi->desc = "descriptor ring base [39:32]";
    rw_f zero[31:8] = 0;
    zero->desc = "must be 0 when the queue is enabled (the base is then at or above 2^40: the
                  enable is refused)";
  } ACQ_BASE_HI @ 0x00C;
  reg {
    rw_f size[3:0] = 0;
    size->desc = "log2 of the descriptor slots, 1..12";
  } ACQ_SIZE @ 0x010;
  reg {
    desc = "host write index: descriptors TAIL .. HEAD - 1 are ready (0 from an accepted
            enable)";
    rwh_f value[31:0] = 0;
  } ACQ_HEAD @ 0x014;
  reg {
    desc = "descriptors fetched";
    ro_f value[31:0] = 0;
  } ACQ_TAIL @ 0x018;
  reg {
    ro_f value[31:0] = 0;
  } ACQ_ERR_ADDR_LO @ 0x01C;
  addr_hi_ro_r ACQ_ERR_ADDR_HI @ 0x020;
  reg {
    ro_f resp[1:0] = 0;
    resp->encode = axi_resp_e;
    ro_f valid[8:8] = 0;
  } ACQ_ERR_RESP @ 0x024;
  reg {
    desc = "job-done records sent, wrapping";
    ro_f value[31:0] = 0;
  } ACQ_JOBS_DONE @ 0x028;
  reg {
    desc = "descriptors refused by the checks, wrapping";
    ro_f value[31:0] = 0;
  } ACQ_JOBS_REFUSED @ 0x02C;
  reg {
    desc = "job cycles of all jobs since the enable, wrapping";
    ro_f value[31:0] = 0;
  } ACQ_CYC_JOB @ 0x030;
  reg {
    desc = "correlator running cycles of all jobs since the enable, wrapping";
    ro_f value[31:0] = 0;
  } ACQ_CYC_MAC @ 0x034;
  reg {
    ro_f tag[7:0] = 0;
    ro_f status[15:8] = 0;
    status->encode = acq_status_e;
    ro_f channel[31:16] = 0xFFFF;
    channel->desc = "handover channel (0xFFFF none)";
  } ACQ_LAST @ 0x038;
  reg {
    desc = "core cycles from the last confirmation to the first slot grant of its
            channel, saturating";
    ro_f value[31:0] = 0;
  } ACQ_HO_LATENCY @ 0x03C;
  reg {
    rw_f pool[POOL_BITS] = 0;
    pool->desc = "bit k: channel 32w + k may be allocated by the handover (bits of channels
                  beyond num_channels read 0 and are ignored on write)";
  } ACQ_HO_POOL[POOL_WORDS] @ 0x040 += 4;
  acg_ho_template ACQ_TEMPLATE[4] @ 0x080 += 0x20;
  reg {
    const_f gc_sections[7:0] = GC_SECTIONS;
    const_f gc_taps_log2[15:8] = GC_TAPS_LOG2;
    const_f doppler_bins[23:16] = DOPPLER_BINS;
    const_f gc_codes_max[31:24] = GC_CODES_MAX;
  } ACQ_CFG @ 0x100;
};

// ---- 0x0D000 Snapshot capture (decoded by the snapshot unit) -------------------------------
addrmap acg_snap #(longint unsigned SBUF_COMP_BITS = 5) {
  name = "Snapshot capture";
  desc = "Snapshot window, start and status; records on the snapshot ring.";

  reg {
    acg_command = true;
    name = "Snapshot command";
    desc = "Both bits set: SLVERR, no effect.";
    wo_f arm[0:0];
    arm->desc = "start a snapshot with SNAP_CFG, SNAP_LEN, SNAP_START and SNAP_OFFSET (SLVERR
                 while busy)";
    wo_f abort[1:1];
    abort->desc = "end the running snapshot (no effect while idle)";
  } SNAP_CMD @ 0x000;

  reg {
    name = "Snapshot status";
    ro_f busy[0:0] = 0;
    ro_f waiting[1:1] = 0;
    w1c_f done[2:2] = 0;
    w1c_f lost[3:3] = 0;
    lost->desc = "ended with SnapOverrun";
    w1c_f refused[4:4] = 0;
    refused->desc = "ended with a refusal (status 4 to 7)";
    w1c_f band_stopped[5:5] = 0;
    w1c_f aborted[6:6] = 0;
    ro_f status[11:8] = 0;
    status->encode = snap_status_e;
    status->desc = "status of the last snapshot that ended";
    ro_f seq[23:16] = 0;
    seq->desc = "sequence number of the last ARM";
  } SNAP_STATUS @ 0x004;

  reg {
    rw_f band[0:0] = 0;
    rw_f mode[4:4] = 0;
    mode->encode = snap_mode_e;
  } SNAP_CFG @ 0x008;
  reg {
    desc = "samples, a multiple of 8 from 8 (checked at the ARM)";
    rw_f value[31:0] = 0;
  } SNAP_LEN @ 0x00C;
  reg {
    desc = "absolute start sample index [31:0]";
    rw_f value[31:0] = 0;
  } SNAP_START_LO @ 0x010;
  reg {
    desc = "absolute start sample index [47:32]";
    rw_f value[15:0] = 0;
  } SNAP_START_HI @ 0x014;
  reg {
    desc = "signed sample offset added to the strobe's sample index";
    rw_f value[31:0] = 0;
  } SNAP_OFFSET @ 0x018;
  reg {
    desc = "first sample index of the running or last snapshot once resolved [31:0]; the read
            captures [47:32]";
    ro_f value[31:0];
  } SNAP_FIRST_LO @ 0x020;
  reg {
    desc = "[47:32] held by the last LO read";
    ro_f value[15:0];
  } SNAP_FIRST_HI @ 0x024;
  reg {
    desc = "samples of the running or last snapshot written into records (cleared at the ARM)";
    ro_f value[31:0] = 0;
  } SNAP_DELIVERED @ 0x028;
  reg {
    const_f record_samples[15:0] = 2032;
    record_samples->desc = "samples per full record";
    const_f beat_samples[23:16] = 8;
    beat_samples->desc = "samples per data beat";
    const_f comp_bits[27:24] = SBUF_COMP_BITS;
    comp_bits->desc = "stored bits per component";
  } SNAP_INFO @ 0x02C;
};

// ---- The whole map -------------------------------------------------------------------------
addrmap acg_regs #(
  longint unsigned NUM_PORTS = 4,
  longint unsigned PORT_SAMPLE_BITS = 4,
  longint unsigned NUM_BANDS = 2,
  longint unsigned SBUF_WORDS_LOG2 = 13,
  longint unsigned SBUF_COMP_BITS = 5,
  longint unsigned NUM_CHANNELS = 128,
  longint unsigned NUM_FINGERS = 8,
  longint unsigned NUM_LANES = 2,
  longint unsigned LANE_SAMPLES = 8,
  longint unsigned NUM_PROFILES = 8,
  longint unsigned MCODE_SLOTS = 16,
  longint unsigned GC_SECTIONS = 16,
  longint unsigned GC_TAPS_LOG2 = 7,
  longint unsigned DOPPLER_BINS = 8,
  longint unsigned GC_CODES_MAX = 4
) {
  name = "Acadia-GNSS registers";
  desc = "AXI4-Lite subordinate, 32-bit registers in a 1 MiB window; address bits [19:12]
          select a 4 KiB region, a region not listed answers SLVERR.";
  default regwidth = 32;
  default accesswidth = 32;

  acg_ident #(
    .NUM_PORTS(NUM_PORTS), .NUM_BANDS(NUM_BANDS), .NUM_LANES(NUM_LANES),
    .NUM_FINGERS(NUM_FINGERS), .NUM_CHANNELS(NUM_CHANNELS), .LANE_SAMPLES(LANE_SAMPLES),
    .SBUF_COMP_BITS(SBUF_COMP_BITS), .SBUF_WORDS_LOG2(SBUF_WORDS_LOG2),
    .MCODE_SLOTS(MCODE_SLOTS), .NUM_PROFILES(NUM_PROFILES),
    .PORT_SAMPLE_BITS(PORT_SAMPLE_BITS)
  ) ident @ 0x00000;

  regfile {
    name = "Front-end ports";
    acg_fe_port PORT[NUM_PORTS] @ 0x0 += 0x100;
  } fe @ 0x01000;

  regfile {
    name = "Bands";
    acg_band BAND[NUM_BANDS] @ 0x0 += 0x40;
  } band @ 0x02000;

  acg_chan #(.NUM_CHANNELS(NUM_CHANNELS)) chan @ 0x03000;

  regfile {
    name = "Finger profiles";
    desc = "Profile changes take effect at once for every channel using the profile.";
    acg_profile #(.NUM_FINGERS(NUM_FINGERS)) PROFILE[NUM_PROFILES] @ 0x0 += 0x40;
  } profile @ 0x04000;

  acg_mcode mcode @ 0x05000;
  acg_perf #(.NUM_LANES(NUM_LANES)) perf @ 0x06000;
  acg_pwr #(
    .NUM_BANDS(NUM_BANDS), .NUM_LANES(NUM_LANES),
    .QSTOP_WORDS(NUM_CHANNELS >= 32 ? NUM_CHANNELS / 32 : 1),
    .QSTOP_BITS(NUM_CHANNELS >= 32 ? 32 : NUM_CHANNELS)
  ) pwr @ 0x07000;
  acg_dma dma @ 0x08000;
  acg_loop #(.LOOP_SETS(4 * NUM_BANDS)) loop @ 0x0A000;
  acg_lock #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .CHG_WORDS(NUM_CHANNELS >= 32 ? NUM_CHANNELS / 32 : 1),
    .CHG_BITS(NUM_CHANNELS >= 32 ? 32 : NUM_CHANNELS)
  ) lock @ 0x0B000;
  acg_acq #(
    .POOL_WORDS(NUM_CHANNELS >= 32 ? NUM_CHANNELS / 32 : 1),
    .POOL_BITS(NUM_CHANNELS >= 32 ? 32 : NUM_CHANNELS),
    .GC_SECTIONS(GC_SECTIONS), .GC_TAPS_LOG2(GC_TAPS_LOG2), .DOPPLER_BINS(DOPPLER_BINS),
    .GC_CODES_MAX(GC_CODES_MAX)
  ) acq @ 0x0C000;
  acg_snap #(.SBUF_COMP_BITS(SBUF_COMP_BITS)) snap @ 0x0D000;
};
