/*
 * Acadia-GNSS driver: the block as an SoC's firmware programs it through its AXI4-Lite
 * registers (doc/registers.rst; offsets and fields from the generated acg_regs.h).
 *
 * The platform supplies the bus accessors (register read and write, system-memory read and
 * write for the descriptor and record rings, a delay for polling) in acg_bus_t; every
 * function returns ACG_OK or a negative acg_err_e. One acg_dev_t per block instance; the
 * functions are not reentrant on one instance.
 *
 * Units: code phases are chips x 2^32 (46 bits: chip in [45:32]); code and carrier rates are
 * NCO words (chips or cycles per band sample x 2^32); sample indices are band samples.
 */
#ifndef ACG_DRV_H
#define ACG_DRV_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef enum {
  ACG_OK = 0,
  ACG_EBUS = -1,      /* a register access answered SLVERR */
  ACG_EREFUSED = -2,  /* the block refused a command or an enable */
  ACG_ETIMEOUT = -3,  /* a command or status did not complete within the poll limit */
  ACG_EINVAL = -4,    /* an argument outside the configuration or the field */
  ACG_EID = -5,       /* ID or VERSION is not this driver's block */
  ACG_EMEM = -6       /* a system-memory access failed */
} acg_err_e;

/* Platform accessors. read/write return 0 for OKAY, nonzero for an error response. */
typedef struct {
  void *ctx;
  int (*read)(void *ctx, uint32_t offset, uint32_t *value);
  int (*write)(void *ctx, uint32_t offset, uint32_t value);
  int (*mem_read)(void *ctx, uint64_t addr, void *data, uint32_t len);
  int (*mem_write)(void *ctx, uint64_t addr, const void *data, uint32_t len);
  void (*delay_ns)(void *ctx, uint32_t ns);
} acg_bus_t;

enum { ACG_RING_EPOCH = 0, ACG_RING_CORR_MAP = 1, ACG_RING_SNAPSHOT = 2, ACG_NUM_RINGS = 3 };

typedef struct {
  uint64_t base;
  uint32_t size_log2;
  uint32_t slot_bytes;
  uint32_t rd;          /* records consumed (RING_RD) */
  uint32_t enabled;
} acg_ring_t;

typedef struct {
  acg_bus_t bus;
  /* Configuration read from CFG0..CFG2 and ACQ_CFG at acg_init. */
  uint32_t num_ports, num_bands, num_lanes, num_fingers, num_channels, lane_samples;
  uint32_t sbuf_comp_bits, sbuf_words_log2, mcode_slots, num_profiles, port_sample_bits;
  uint32_t gc_sections, gc_taps_log2, doppler_bins, gc_codes_max;
  /* Polling: interval and number of polls before ACG_ETIMEOUT. */
  uint32_t poll_ns, poll_limit;
  acg_ring_t ring[ACG_NUM_RINGS];
  uint64_t acq_base;
  uint32_t acq_size_log2, acq_head;
  uint32_t last_cmd_status; /* CHAN/LOOP/LOCK_CMD_STATUS of the last command */
} acg_dev_t;

/* ---- Init and reset ------------------------------------------------------------------------ */
/* Checks ID and VERSION, reads the configuration. */
int acg_init(acg_dev_t *dev, const acg_bus_t *bus);
/* Back to an idle block without a reset: interrupts off, channels stopped, rings, acquisition
 * queue and bands disabled, interrupt status cleared. */
int acg_quiet(acg_dev_t *dev);

/* ---- Ports and bands ------------------------------------------------------------------------ */
typedef struct {
  uint32_t fmt;        /* rf_fmt_e */
  uint32_t decim;      /* decim_e */
  uint32_t shift;      /* 8 = unity gain */
  uint32_t blank_thr;  /* 0 = off */
  uint32_t blank_win;
  uint32_t hist_win;   /* 2^(8+n) samples, n <= 12 */
} acg_port_cfg_t;

int acg_port_config(acg_dev_t *dev, uint32_t port, const acg_port_cfg_t *cfg);
/* Enables the band on the port and waits until it runs (ACG_EREFUSED: configuration refused). */
int acg_band_start(acg_dev_t *dev, uint32_t band, uint32_t port);
int acg_band_stop(acg_dev_t *dev, uint32_t band);
/* The band's 48-bit write index (LO then HI). */
int acg_band_wr_idx(acg_dev_t *dev, uint32_t band, uint64_t *wr_idx);
/* The port's START_TAG (port count of band sample 0). */
int acg_port_start_tag(acg_dev_t *dev, uint32_t port, uint64_t *tag);

/* ---- Finger profiles ------------------------------------------------------------------------ */
/* weights: 16 taps, each -2, -1, 0, +1 or +2, at most four nonzero. */
int acg_profile_write(acg_dev_t *dev, uint32_t profile, uint32_t finger, const int weights[16]);

/* ---- Channels ------------------------------------------------------------------------------- */
typedef struct {
  uint32_t band, code_src, mcode_slot, code_len;
  uint32_t lfsr_a_len, lfsr_b_len, lfsr_a_taps, lfsr_a_init, lfsr_b_taps, lfsr_b_init;
  uint32_t lfsr_a_short, boc_en, sec_len;
  uint32_t sec_code[4];  /* chip i in bit i % 32 of word i / 32 */
  uint32_t epoch_periods, loop_closed;
} acg_chan_cfg_t;

typedef struct {
  uint64_t start_idx;
  uint32_t code_chip, code_frac, sec_idx, period_idx, carr_phase;
} acg_chan_start_t;

typedef struct {
  uint32_t code_rate, carr_rate, profile, tap_spacing;
} acg_chan_shadow_t;

typedef struct {
  uint32_t state;  /* chan_state_e */
  uint32_t epoch, code_chip, code_frac, carr_phase, code_rate, carr_rate, late_updates;
  uint64_t next_rd_idx;
} acg_chan_status_t;

int acg_chan_start(acg_dev_t *dev, uint32_t chan, const acg_chan_cfg_t *cfg,
                   const acg_chan_start_t *start, const acg_chan_shadow_t *shadow);
int acg_chan_stop(acg_dev_t *dev, uint32_t chan);
/* Host shadow, applied at the channel's next epoch boundary. */
int acg_chan_shadow(acg_dev_t *dev, uint32_t chan, const acg_chan_shadow_t *shadow);
int acg_chan_state(acg_dev_t *dev, uint32_t chan, uint32_t *state);
int acg_chan_read(acg_dev_t *dev, uint32_t chan, acg_chan_status_t *status);

/* ---- Tracking loops ------------------------------------------------------------------------- */
enum {
  ACG_LOOP_GRP_CTRL = 1u << 0,
  ACG_LOOP_GRP_PROF = 1u << 1,
  ACG_LOOP_GRP_AID = 1u << 2,
  ACG_LOOP_GRP_OVR = 1u << 3,
  ACG_LOOP_GRP_ALL = 0xFu
};

typedef struct {
  uint32_t enable, override, pilot, band, fe, fp, fl, lock_sel;
  uint32_t set_pull, set_track, set_long;
  int32_t ratio;                   /* 20 bits, units of 2^-24 */
  int32_t carr_aid, code_aid;      /* host aiding words */
  uint32_t carr_ovr, code_ovr;     /* host override words */
} acg_loop_params_t;

/* WRITE of the groups (ACG_LOOP_GRP_*) with a timing (loop_timing_e) and, for timing 2, the
 * epoch at whose boundary the parameters switch. */
int acg_loop_write(acg_dev_t *dev, uint32_t chan, const acg_loop_params_t *prm, uint32_t groups,
                   uint32_t timing, uint32_t at_epoch);
/* Host Doppler aiding: the aiding group only. */
int acg_loop_aiding(acg_dev_t *dev, uint32_t chan, int32_t carr_aid, int32_t code_aid,
                    uint32_t timing, uint32_t at_epoch);
/* Override on (the control group with override set and the override words) or off. */
int acg_loop_override(acg_dev_t *dev, uint32_t chan, const acg_loop_params_t *prm, uint32_t on);
int acg_loop_reset(acg_dev_t *dev, uint32_t chan);

typedef struct {
  uint32_t mant, shift;  /* coefficient = mant x 2^-shift */
} acg_coef_t;

enum {
  ACG_K1 = 0, ACG_K2, ACG_K3, ACG_F2, ACG_F3, ACG_G, ACG_W, ACG_Q, ACG_D6, ACG_D7,
  ACG_NUM_COEFS
};
enum { ACG_MODE_FLL_WIDE = 1u << 0, ACG_MODE_COH_SYM = 1u << 1 };

int acg_loop_set_write(acg_dev_t *dev, uint32_t set, const acg_coef_t coef[ACG_NUM_COEFS],
                       uint32_t mode);

/* Coefficient design of the tracking-loop unit page ("Coefficient sets and design"). */
typedef struct {
  double bp;          /* PLL noise bandwidth, Hz */
  int third;          /* third-order PLL (else second) */
  double bf;          /* FLL noise bandwidth, Hz (0: none) */
  int fll_second;     /* second-order FLL */
  double bc;          /* code-loop noise bandwidth, Hz */
  int bc_second;      /* second-order DLL */
  double t;           /* epoch, s */
  uint32_t length;    /* epochs per coherent period (coh_sym), 1 without */
  double fs_hz;       /* band sample rate */
  double spacing;     /* early-late spacing, chips */
} acg_loop_design_t;

/* The ten coefficient values of a set (ACG_K1 .. ACG_D7). */
int acg_design_values(const acg_loop_design_t *d, double value[ACG_NUM_COEFS]);
/* (M, S) with M x 2^-S closest to value, M as large as 16 bits allow. */
int acg_coef_encode(double value, acg_coef_t *coef);
int acg_design_set(const acg_loop_design_t *d, acg_coef_t coef[ACG_NUM_COEFS]);

/* ---- Lock unit ------------------------------------------------------------------------------ */
typedef struct {
  uint32_t enable, fl_en, fl_auto, mode, fp, ps;
  uint32_t win, sym_len, sym_ofs, cn0_ofs;
  int32_t corr;
} acg_lock_params_t;

int acg_lock_write(acg_dev_t *dev, uint32_t chan, const acg_lock_params_t *prm);
/* A global register of the lock window (offset from 0x0B000). */
int acg_lock_global(acg_dev_t *dev, uint32_t offset, uint32_t value);

/* ---- Rings and interrupts ------------------------------------------------------------------- */
/* A record read from a ring slot: its system-memory address and its first bytes (the whole
 * slot, or ACG_SLOT_READ_MAX bytes of a larger one: the rest is read from addr). */
typedef void (*acg_record_fn)(void *arg, uint32_t ring, uint32_t index, uint64_t addr,
                              const uint8_t *slot, uint32_t bytes);

#define ACG_SLOT_READ_MAX 4096u

int acg_ring_enable(acg_dev_t *dev, uint32_t ring, uint64_t base, uint32_t size_log2,
                    uint32_t coalesce, uint32_t timeout);
int acg_ring_disable(acg_dev_t *dev, uint32_t ring);
/* Every record exposed since the last call, in ring order, then RING_RD; returns the count or
 * an error. */
int acg_ring_service(acg_dev_t *dev, uint32_t ring, acg_record_fn fn, void *arg);

int acg_irq_enable(acg_dev_t *dev, uint32_t mask);
/* The interrupt handler: reads IRQ_STATUS, services the rings whose threshold bit is set,
 * clears what it read; *status gets the bits handled. Returns the records serviced. */
int acg_irq_service(acg_dev_t *dev, acg_record_fn fn, void *arg, uint32_t *status);

/* ---- Acquisition ---------------------------------------------------------------------------- */
typedef struct {
  uint32_t code_src, boc_en, templ, mcode_slot, code_len;
  uint32_t lfsr_a_len, lfsr_a_taps, lfsr_a_init, lfsr_a_short;
  uint32_t lfsr_b_len, lfsr_b_taps, lfsr_b_init;
  uint64_t mcode_addr;  /* code_src 1 */
} acg_acq_code_t;

typedef struct {
  uint32_t tag, prio, band, rate, groups, map_dump, bypass, handover, start_mode, map_shift;
  uint32_t ncoh, ncnc, phase_count, thr, qthr;
  uint64_t start_idx;
  int32_t dopp_centre, dopp_step;
  uint32_t code_rate, rho_chip, rho_frac;
  acg_acq_code_t code[4];
} acg_acq_desc_t;

typedef struct {
  uint32_t hyp, bin, code, amplitude;
} acg_acq_peak_t;

typedef struct {
  uint32_t tag, status, peaks, ho_chan, detected, confirmed, handed_over;
  uint64_t n0, ho_start;
  uint32_t floor, mac_cycles, job_cycles, conf_floor;
  acg_acq_peak_t peak[8];
  acg_acq_peak_t conf_peak;
} acg_job_done_t;

#define ACG_DESC_BYTES 128u
#define ACG_JOB_DONE_BYTES 176u

void acg_acq_desc_pack(const acg_acq_desc_t *desc, uint8_t out[ACG_DESC_BYTES]);
/* A job-done record (11 beats); ACG_EINVAL when the record type is not RecJobDone. */
int acg_job_done_decode(const uint8_t *rec, uint32_t bytes, acg_job_done_t *out);

int acg_acq_enable(acg_dev_t *dev, uint64_t base, uint32_t size_log2);
int acg_acq_disable(acg_dev_t *dev);
/* Writes the descriptor into the ring slot at the host's head and publishes it (ACQ_HEAD). */
int acg_acq_submit(acg_dev_t *dev, const acg_acq_desc_t *desc);
int acg_acq_pool(acg_dev_t *dev, const uint32_t *words, uint32_t count);

/* A start index for a job of `samples` band samples: wr_idx - samples, every sample written;
 * the oldest is overwritten after (buffer - samples) more band samples, of which `margin` must
 * be left for the job to wait and run (ACG_EINVAL when samples + margin exceed the buffer). */
int acg_acq_start_index(acg_dev_t *dev, uint32_t band, uint32_t samples, uint32_t margin,
                        uint64_t *start_idx);

/* ---- Acquisition result to tracking start --------------------------------------------------- */
/* Code phase (chips x 2^32, modulo the code's length) of code group g at band sample n for
 * hypothesis hyp of a job with start index n0 (acquisition unit page, "Hypothesis index"). */
uint64_t acg_acq_code_phase(const acg_acq_desc_t *desc, uint32_t g, uint32_t gc_taps,
                            uint64_t n0, uint32_t hyp, uint64_t n);
/* Carrier-rate word of bin b. */
uint32_t acg_acq_bin_rate(const acg_acq_desc_t *desc, uint32_t doppler_bins, uint32_t bin);
/* The code phase of the earliest delay-line tap (START's and the record's reference) that puts
 * the prompt finger's tap (prompt_tap, spacing tap_spacing + 1 samples) on prompt_phase. */
uint64_t acg_phase_from_prompt(uint64_t prompt_phase, uint32_t code_rate, uint32_t prompt_tap,
                               uint32_t tap_spacing, uint32_t code_len);
/* The prompt tap's code phase from the earliest tap's. */
uint64_t acg_phase_to_prompt(uint64_t tap0_phase, uint32_t code_rate, uint32_t prompt_tap,
                             uint32_t tap_spacing, uint32_t code_len);
/* Start values of a tracking channel for a job's peak: the band's write index plus margin
 * (rounded down to a lane group of 64 samples), the code phase of the peak's code there
 * referred to the prompt tap, the bin's carrier rate; carrier phase 0. */
int acg_acq_project(acg_dev_t *dev, const acg_acq_desc_t *desc, const acg_job_done_t *job,
                    uint32_t peak, uint32_t margin, uint32_t prompt_tap, uint32_t tap_spacing,
                    acg_chan_start_t *start, acg_chan_shadow_t *shadow);

/* ---- Snapshot capture ---------------------------------------------------------------------- */
typedef struct {
  uint32_t busy, waiting;
  uint32_t done, lost, refused, band_stopped, aborted;  /* sticky, cleared by acg_snap_wait */
  uint32_t status;  /* snap_status_e of the last snapshot that ended */
  uint32_t seq;     /* sequence number of the last ARM */
  uint64_t first;   /* first sample index once resolved */
  uint32_t delivered;
} acg_snap_status_t;

/* ARM: `samples` (a multiple of 8) from band sample start_idx (mode snap_mode_e absolute) or from
 * the band's port's time-capture strobe plus offset (mode strobe); records on the snapshot ring.
 * ACG_EREFUSED when a snapshot is still running (the ARM answered SLVERR). */
int acg_snap_arm(acg_dev_t *dev, uint32_t band, uint32_t mode, uint32_t samples,
                 uint64_t start_idx, int32_t offset);
int acg_snap_abort(acg_dev_t *dev);
int acg_snap_status(acg_dev_t *dev, acg_snap_status_t *status);
/* Polls until the snapshot has ended, then clears its sticky bits; *status the final state. */
int acg_snap_wait(acg_dev_t *dev, acg_snap_status_t *status);

/* ---- Power control -------------------------------------------------------------------------- */
/* The quiesce itself is the SoC's Q-Channel request (pins); software sets its drain bound and
 * the clock gating, reads why a request was denied, and after an accepted quiesce restarts the
 * channels it stopped. */
typedef struct {
  uint32_t state;        /* pwr_state_e */
  uint32_t draining;     /* state drain, flush or stop */
  uint32_t deny_reason;  /* pwr_deny_e of the last denied request */
  uint32_t acq_drained, lanes_parked, lock_loop_idle, dma_drained, dma_drain_blocked, snap_idle;
  uint32_t accepted, denied;  /* sticky */
  uint32_t drain_cycles;      /* core cycles of the last drain */
} acg_pwr_status_t;

enum {
  ACG_CG_BAND0 = 1u << 0,
  ACG_CG_BAND1 = 1u << 1,
  ACG_CG_ACQ = 1u << 2,
  ACG_CG_LOOP_LOCK = 1u << 3,
  ACG_CG_DMA = 1u << 4,
  ACG_CG_LANE0 = 1u << 8,
  ACG_CG_LANE1 = 1u << 9
};

int acg_pwr_status(acg_dev_t *dev, acg_pwr_status_t *status);
/* Clears the sticky accepted and denied bits. */
int acg_pwr_clear_events(acg_dev_t *dev);
int acg_pwr_drain_limit(acg_dev_t *dev, uint32_t core_cycles);
/* Hardware clock gating allowed for the units of ACG_CG_* (absent bands and lanes ignored). */
int acg_pwr_clock_gating(acg_dev_t *dev, uint32_t units);
/* PWR_CYCLES and each lane's gated cycles since the last clear (48 bits each; gated has
 * num_lanes entries); clear != 0 then clears them. */
int acg_pwr_counters(acg_dev_t *dev, uint64_t *cycles, uint64_t *gated, uint32_t clear);
/* The channels an accepted quiesce stopped (bit c % 32 of word c / 32), read and cleared;
 * words holds max(1, num_channels / 32) words. */
int acg_pwr_stopped_channels(acg_dev_t *dev, uint32_t *words);

#ifdef __cplusplus
}
#endif

#endif /* ACG_DRV_H */
