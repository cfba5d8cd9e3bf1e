/*
 * Acadia-GNSS driver: register sequences (doc/registers.rst and the unit pages' register
 * windows). Offsets are offsetof() into the generated acg_regs_t (the main configuration's
 * layout; the other configurations have the same offsets and fewer instances, which the
 * driver takes from CFG0..CFG2); fields through the generated _bp/_bm macros.
 */
#include "acg_drv.h"

#include <stddef.h>
#include <string.h>

#include "acg_regs.h"
#include "acg_regs_enums.h"

#define REG(member) ((uint32_t)offsetof(acg_regs_t, member))
#define FLD(name, v) ((((uint32_t)(v)) << name##_bp) & (uint32_t)name##_bm)
#define GET(name, w) ((((uint32_t)(w)) & (uint32_t)name##_bm) >> name##_bp)

/* Strides of the register arrays. */
#define PORT_STRIDE ((uint32_t)sizeof(acg_fe_port__stride100_t))
#define BAND_STRIDE ((uint32_t)sizeof(acg_band__stride40_t))
#define RING_STRIDE ((uint32_t)sizeof(acg_ring__stride40_t))
#define SET_STRIDE ((uint32_t)sizeof(acg_coef_set__stride40_t))
#define PROFILE_STRIDE ((uint32_t)sizeof(acg_profile_t))
#define FINGER_STRIDE ((uint32_t)sizeof(acg_finger_t))
#define TEMPLATE_STRIDE ((uint32_t)sizeof(acg_ho_template__stride20_t))

#define PORT_REG(p, r) (REG(fe.PORT[0].r) + (p) * PORT_STRIDE)
#define BAND_REG(b, r) (REG(band.BAND[0].r) + (b) * BAND_STRIDE)
#define RING_REG(i, r) (REG(dma.RING[0].r) + (i) * RING_STRIDE)

#define CMD_BUSY CMD_STATUS_R__BUSY_bm
#define CMD_REFUSED CMD_STATUS_R__REFUSED_bm

#define BEAT_BYTES 16u
#define LOOP_SETS_PER_BAND 4u
#define LANE_GROUP 64u

static int rd(acg_dev_t *dev, uint32_t off, uint32_t *value) {
  return dev->bus.read(dev->bus.ctx, off, value) ? ACG_EBUS : ACG_OK;
}

static int wr(acg_dev_t *dev, uint32_t off, uint32_t value) {
  return dev->bus.write(dev->bus.ctx, off, value) ? ACG_EBUS : ACG_OK;
}

#define TRY(expr)           \
  do {                      \
    int rc_ = (expr);       \
    if (rc_ < 0) return rc_; \
  } while (0)

static void pause(acg_dev_t *dev) {
  if (dev->bus.delay_ns) dev->bus.delay_ns(dev->bus.ctx, dev->poll_ns);
}

/* Polls off until (value & mask) == want. */
static int poll(acg_dev_t *dev, uint32_t off, uint32_t mask, uint32_t want, uint32_t *last) {
  uint32_t value = 0;
  for (uint32_t k = 0; k <= dev->poll_limit; k++) {
    TRY(rd(dev, off, &value));
    if ((value & mask) == want) {
      if (last) *last = value;
      return ACG_OK;
    }
    pause(dev);
  }
  if (last) *last = value;
  return ACG_ETIMEOUT;
}

/* A command register write, then its status until not busy; refused -> ACG_EREFUSED. */
static int command(acg_dev_t *dev, uint32_t cmd_off, uint32_t status_off, uint32_t word) {
  uint32_t status = 0;
  TRY(wr(dev, cmd_off, word));
  TRY(poll(dev, status_off, CMD_BUSY, 0, &status));
  dev->last_cmd_status = status;
  return (status & CMD_REFUSED) ? ACG_EREFUSED : ACG_OK;
}

static int read48(acg_dev_t *dev, uint32_t lo_off, uint64_t *value) {
  uint32_t lo = 0;
  uint32_t hi = 0;
  /* LO first: it captures HI. */
  TRY(rd(dev, lo_off, &lo));
  TRY(rd(dev, lo_off + 4u, &hi));
  *value = ((uint64_t)(hi & 0xFFFFu) << 32) | lo;
  return ACG_OK;
}

/* ---- Init and reset ------------------------------------------------------------------------ */
int acg_init(acg_dev_t *dev, const acg_bus_t *bus) {
  uint32_t id = 0;
  uint32_t version = 0;
  uint32_t cfg0 = 0;
  uint32_t cfg1 = 0;
  uint32_t cfg2 = 0;
  uint32_t acq = 0;
  if (!dev || !bus || !bus->read || !bus->write) return ACG_EINVAL;
  memset(dev, 0, sizeof(*dev));
  dev->bus = *bus;
  dev->poll_ns = 200;
  dev->poll_limit = 1000;
  TRY(rd(dev, REG(ident.ID), &id));
  TRY(rd(dev, REG(ident.VERSION), &version));
  if (id != ACG_IDENT__ID__ID_reset || GET(ACG_IDENT__VERSION__MAJOR, version) != 1u) {
    return ACG_EID;
  }
  TRY(rd(dev, REG(ident.CFG0), &cfg0));
  TRY(rd(dev, REG(ident.CFG1), &cfg1));
  TRY(rd(dev, REG(ident.CFG2), &cfg2));
  TRY(rd(dev, REG(acq.ACQ_CFG), &acq));
  dev->num_ports = GET(ACG_IDENT__CFG0__NUM_PORTS, cfg0);
  dev->num_bands = GET(ACG_IDENT__CFG0__NUM_BANDS, cfg0);
  dev->num_lanes = GET(ACG_IDENT__CFG0__NUM_LANES, cfg0);
  dev->num_fingers = GET(ACG_IDENT__CFG0__NUM_FINGERS, cfg0);
  dev->num_channels = GET(ACG_IDENT__CFG1__NUM_CHANNELS, cfg1);
  dev->lane_samples = GET(ACG_IDENT__CFG1__LANE_SAMPLES, cfg1);
  dev->sbuf_comp_bits = GET(ACG_IDENT__CFG1__SBUF_COMP_BITS, cfg1);
  dev->sbuf_words_log2 = GET(ACG_IDENT__CFG2__SBUF_WORDS_LOG2, cfg2);
  dev->mcode_slots = GET(ACG_IDENT__CFG2__MCODE_SLOTS, cfg2);
  dev->num_profiles = GET(ACG_IDENT__CFG2__NUM_PROFILES, cfg2);
  dev->port_sample_bits = GET(ACG_IDENT__CFG2__PORT_SAMPLE_BITS, cfg2);
  dev->gc_sections = GET(ACG_ACQ__ACQ_CFG__GC_SECTIONS, acq);
  dev->gc_taps_log2 = GET(ACG_ACQ__ACQ_CFG__GC_TAPS_LOG2, acq);
  dev->doppler_bins = GET(ACG_ACQ__ACQ_CFG__DOPPLER_BINS, acq);
  dev->gc_codes_max = GET(ACG_ACQ__ACQ_CFG__GC_CODES_MAX, acq);
  /* Ring slot sizes (registers page): epoch 4 + NF/2 beats, map 1 + S T / 4, snapshot 256. */
  dev->ring[ACG_RING_EPOCH].slot_bytes = BEAT_BYTES * (4u + dev->num_fingers / 2u);
  dev->ring[ACG_RING_CORR_MAP].slot_bytes =
      BEAT_BYTES * (1u + (dev->gc_sections << dev->gc_taps_log2) / 4u);
  dev->ring[ACG_RING_SNAPSHOT].slot_bytes = BEAT_BYTES * 256u;
  if (dev->num_ports == 0 || dev->num_bands == 0 || dev->num_channels == 0) return ACG_EID;
  return ACG_OK;
}

int acg_quiet(acg_dev_t *dev) {
  TRY(wr(dev, REG(ident.IRQ_ENABLE), 0));
  for (uint32_t c = 0; c < dev->num_channels; c++) {
    uint32_t state = 0;
    TRY(acg_chan_state(dev, c, &state));
    if (state == ACG_CHAN_STARTING || state == ACG_CHAN_RUNNING) TRY(acg_chan_stop(dev, c));
  }
  TRY(acg_acq_disable(dev));
  for (uint32_t r = 0; r < ACG_NUM_RINGS; r++) TRY(acg_ring_disable(dev, r));
  for (uint32_t b = 0; b < dev->num_bands; b++) TRY(acg_band_stop(dev, b));
  TRY(wr(dev, REG(ident.IRQ_STATUS), 0xFFFFFFFFu));
  return ACG_OK;
}

/* ---- Ports and bands ------------------------------------------------------------------------ */
int acg_port_config(acg_dev_t *dev, uint32_t port, const acg_port_cfg_t *c) {
  if (port >= dev->num_ports || c->decim > ACG_DECIM40 || c->hist_win > 12u) return ACG_EINVAL;
  return wr(dev, PORT_REG(port, FE_CFG),
            FLD(ACG_FE_PORT__FE_CFG__FMT, c->fmt) | FLD(ACG_FE_PORT__FE_CFG__DECIM, c->decim) |
                FLD(ACG_FE_PORT__FE_CFG__SHIFT, c->shift) |
                FLD(ACG_FE_PORT__FE_CFG__BLANK_THR, c->blank_thr) |
                FLD(ACG_FE_PORT__FE_CFG__BLANK_WIN, c->blank_win) |
                FLD(ACG_FE_PORT__FE_CFG__HIST_WIN, c->hist_win));
}

int acg_band_start(acg_dev_t *dev, uint32_t band, uint32_t port) {
  uint32_t status = 0;
  uint32_t done = ACG_BAND__BAND_STATUS__RUNNING_bm | ACG_BAND__BAND_STATUS__CFG_REFUSED_bm;
  if (band >= dev->num_bands || port >= dev->num_ports) return ACG_EINVAL;
  TRY(wr(dev, BAND_REG(band, BAND_STATUS), ACG_BAND__BAND_STATUS__CFG_REFUSED_bm));
  TRY(wr(dev, BAND_REG(band, BAND_CTRL),
         FLD(ACG_BAND__BAND_CTRL__ENABLE, 1) | FLD(ACG_BAND__BAND_CTRL__PORT, port)));
  /* The enable crosses to the sample clock and back. */
  for (uint32_t k = 0; k <= dev->poll_limit; k++) {
    TRY(rd(dev, BAND_REG(band, BAND_STATUS), &status));
    if (status & done) break;
    pause(dev);
  }
  if (status & ACG_BAND__BAND_STATUS__CFG_REFUSED_bm) return ACG_EREFUSED;
  return (status & ACG_BAND__BAND_STATUS__RUNNING_bm) ? ACG_OK : ACG_ETIMEOUT;
}

int acg_band_stop(acg_dev_t *dev, uint32_t band) {
  uint32_t ctrl = 0;
  if (band >= dev->num_bands) return ACG_EINVAL;
  TRY(rd(dev, BAND_REG(band, BAND_CTRL), &ctrl));
  return wr(dev, BAND_REG(band, BAND_CTRL), ctrl & ~(uint32_t)ACG_BAND__BAND_CTRL__ENABLE_bm);
}

int acg_band_wr_idx(acg_dev_t *dev, uint32_t band, uint64_t *wr_idx) {
  if (band >= dev->num_bands) return ACG_EINVAL;
  return read48(dev, BAND_REG(band, WR_IDX_LO), wr_idx);
}

int acg_port_start_tag(acg_dev_t *dev, uint32_t port, uint64_t *tag) {
  if (port >= dev->num_ports) return ACG_EINVAL;
  return read48(dev, PORT_REG(port, START_TAG_LO), tag);
}

/* ---- Finger profiles ------------------------------------------------------------------------ */
static int weight_code(int w, uint32_t *code) {
  switch (w) {
    case 0: *code = ACG_WEIGHT_ZERO; return ACG_OK;
    case 1: *code = ACG_WEIGHT_PLUS1; return ACG_OK;
    case 2: *code = ACG_WEIGHT_PLUS2; return ACG_OK;
    case -1: *code = ACG_WEIGHT_MINUS1; return ACG_OK;
    case -2: *code = ACG_WEIGHT_MINUS2; return ACG_OK;
    default: return ACG_EINVAL;
  }
}

int acg_profile_write(acg_dev_t *dev, uint32_t profile, uint32_t finger, const int weights[16]) {
  uint32_t lo = 0;
  uint32_t hi = 0;
  uint32_t nonzero = 0;
  uint32_t base = REG(profile.PROFILE[0].FINGER[0].PROFILE_LO) + profile * PROFILE_STRIDE +
                  finger * FINGER_STRIDE;
  if (profile >= dev->num_profiles || finger >= dev->num_fingers) return ACG_EINVAL;
  for (uint32_t j = 0; j < 16u; j++) {
    uint32_t code = 0;
    TRY(weight_code(weights[j], &code));
    nonzero += weights[j] != 0;
    /* Tap j in [3j+2:3j] of LO (taps 0..9) or [3(j-10)+2:3(j-10)] of HI. */
    if (j < 10u) {
      lo |= code << (3u * j);
    } else {
      hi |= code << (3u * (j - 10u));
    }
  }
  if (nonzero > 4u) return ACG_EINVAL;
  TRY(wr(dev, base, lo));
  return wr(dev, base + 4u, hi);
}

/* ---- Channels ------------------------------------------------------------------------------- */
static uint32_t chan_cmd(uint32_t chan, uint32_t op) {
  return FLD(ACG_CHAN__CHAN_CMD__CHANNEL, chan) | FLD(ACG_CHAN__CHAN_CMD__OP, op);
}

static int stage_shadow(acg_dev_t *dev, const acg_chan_shadow_t *s) {
  TRY(wr(dev, REG(chan.STG_SHADOW0), s->code_rate));
  TRY(wr(dev, REG(chan.STG_SHADOW1), s->carr_rate));
  return wr(dev, REG(chan.STG_SHADOW2),
            FLD(ACG_CHAN__STG_SHADOW2__PROFILE, s->profile) |
                FLD(ACG_CHAN__STG_SHADOW2__TAP_SPACING, s->tap_spacing));
}

int acg_chan_start(acg_dev_t *dev, uint32_t chan, const acg_chan_cfg_t *c,
                   const acg_chan_start_t *s, const acg_chan_shadow_t *sh) {
  if (chan >= dev->num_channels) return ACG_EINVAL;
  TRY(wr(dev, REG(chan.STG_CFG0),
         FLD(ACG_CHAN__STG_CFG0__CODE_LEN, c->code_len) |
             FLD(ACG_CHAN__STG_CFG0__LFSR_A_LEN, c->lfsr_a_len) |
             FLD(ACG_CHAN__STG_CFG0__LFSR_B_LEN, c->lfsr_b_len) |
             FLD(ACG_CHAN__STG_CFG0__BOC_EN, c->boc_en) |
             FLD(ACG_CHAN__STG_CFG0__LOOP_CLOSED, c->loop_closed) |
             FLD(ACG_CHAN__STG_CFG0__EPOCH_PERIODS, c->epoch_periods)));
  TRY(wr(dev, REG(chan.STG_CFG1), FLD(ACG_CHAN__STG_CFG1__LFSR_A_TAPS, c->lfsr_a_taps) |
                                      FLD(ACG_CHAN__STG_CFG1__LFSR_A_INIT, c->lfsr_a_init)));
  TRY(wr(dev, REG(chan.STG_CFG2), FLD(ACG_CHAN__STG_CFG2__LFSR_B_TAPS, c->lfsr_b_taps) |
                                      FLD(ACG_CHAN__STG_CFG2__LFSR_B_INIT, c->lfsr_b_init)));
  TRY(wr(dev, REG(chan.STG_CFG3),
         FLD(ACG_CHAN__STG_CFG3__LFSR_A_SHORT, c->lfsr_a_short) |
             FLD(ACG_CHAN__STG_CFG3__SEC_LEN, c->sec_len) | FLD(ACG_CHAN__STG_CFG3__BAND, c->band) |
             FLD(ACG_CHAN__STG_CFG3__CODE_SRC, c->code_src) |
             FLD(ACG_CHAN__STG_CFG3__MCODE_SLOT, c->mcode_slot)));
  TRY(wr(dev, REG(chan.STG_CFG4), c->sec_code[0]));
  TRY(wr(dev, REG(chan.STG_CFG5), c->sec_code[1]));
  TRY(wr(dev, REG(chan.STG_CFG6), c->sec_code[2]));
  TRY(wr(dev, REG(chan.STG_CFG7), c->sec_code[3]));
  TRY(wr(dev, REG(chan.STG_START0), (uint32_t)s->start_idx));
  TRY(wr(dev, REG(chan.STG_START1),
         FLD(ACG_CHAN__STG_START1__START_IDX_HI, (uint32_t)(s->start_idx >> 32))));
  TRY(wr(dev, REG(chan.STG_START2), FLD(ACG_CHAN__STG_START2__CODE_CHIP, s->code_chip) |
                                        FLD(ACG_CHAN__STG_START2__SEC_IDX, s->sec_idx) |
                                        FLD(ACG_CHAN__STG_START2__PERIOD_IDX, s->period_idx)));
  TRY(wr(dev, REG(chan.STG_START3), s->code_frac));
  TRY(wr(dev, REG(chan.STG_START4), s->carr_phase));
  TRY(stage_shadow(dev, sh));
  return command(dev, REG(chan.CHAN_CMD), REG(chan.CHAN_CMD_STATUS),
                 chan_cmd(chan, ACG_CHAN_CMD_START));
}

int acg_chan_stop(acg_dev_t *dev, uint32_t chan) {
  if (chan >= dev->num_channels) return ACG_EINVAL;
  return command(dev, REG(chan.CHAN_CMD), REG(chan.CHAN_CMD_STATUS),
                 chan_cmd(chan, ACG_CHAN_CMD_STOP));
}

int acg_chan_shadow(acg_dev_t *dev, uint32_t chan, const acg_chan_shadow_t *shadow) {
  if (chan >= dev->num_channels) return ACG_EINVAL;
  TRY(stage_shadow(dev, shadow));
  return command(dev, REG(chan.CHAN_CMD), REG(chan.CHAN_CMD_STATUS),
                 chan_cmd(chan, ACG_CHAN_CMD_SHADOW));
}

int acg_chan_state(acg_dev_t *dev, uint32_t chan, uint32_t *state) {
  uint32_t word = 0;
  if (chan >= dev->num_channels) return ACG_EINVAL;
  TRY(rd(dev, REG(chan.CHAN_STATE[0]) + 4u * (chan / 8u), &word));
  *state = (word >> (4u * (chan % 8u))) & 0xFu;
  return ACG_OK;
}

int acg_chan_read(acg_dev_t *dev, uint32_t chan, acg_chan_status_t *st) {
  uint32_t w[10];
  if (chan >= dev->num_channels) return ACG_EINVAL;
  TRY(command(dev, REG(chan.CHAN_CMD), REG(chan.CHAN_CMD_STATUS),
              chan_cmd(chan, ACG_CHAN_CMD_READ)));
  for (uint32_t k = 0; k < 10u; k++) TRY(rd(dev, REG(chan.READBACK0) + 4u * k, &w[k]));
  st->state = GET(ACG_CHAN__READBACK0__STATE, w[0]);
  st->epoch = w[1];
  st->next_rd_idx = ((uint64_t)GET(ACG_CHAN__READBACK3__NEXT_RD_IDX_HI, w[3]) << 32) | w[2];
  st->code_chip = GET(ACG_CHAN__READBACK4__CODE_CHIP, w[4]);
  st->code_frac = w[5];
  st->carr_phase = w[6];
  st->code_rate = w[7];
  st->carr_rate = w[8];
  st->late_updates = w[9];
  return ACG_OK;
}

/* ---- Tracking loops ------------------------------------------------------------------------- */
static int loop_stage(acg_dev_t *dev, const acg_loop_params_t *p, uint32_t groups) {
  if (groups & ACG_LOOP_GRP_CTRL) {
    TRY(wr(dev, REG(loop.STG_CTRL),
           FLD(ACG_LOOP__STG_CTRL__ENABLE, p->enable) |
               FLD(ACG_LOOP__STG_CTRL__OVERRIDE, p->override) |
               FLD(ACG_LOOP__STG_CTRL__PILOT, p->pilot) | FLD(ACG_LOOP__STG_CTRL__BAND, p->band) |
               FLD(ACG_LOOP__STG_CTRL__FE, p->fe) | FLD(ACG_LOOP__STG_CTRL__FP, p->fp) |
               FLD(ACG_LOOP__STG_CTRL__FL, p->fl) |
               FLD(ACG_LOOP__STG_CTRL__LOCK_SEL, p->lock_sel)));
  }
  if (groups & ACG_LOOP_GRP_PROF) {
    TRY(wr(dev, REG(loop.STG_SETS), FLD(ACG_LOOP__STG_SETS__SET_PULL, p->set_pull) |
                                        FLD(ACG_LOOP__STG_SETS__SET_TRACK, p->set_track) |
                                        FLD(ACG_LOOP__STG_SETS__SET_LONG, p->set_long)));
    TRY(wr(dev, REG(loop.STG_RATIO), FLD(ACG_LOOP__STG_RATIO__RATIO, (uint32_t)p->ratio)));
  }
  if (groups & ACG_LOOP_GRP_AID) {
    TRY(wr(dev, REG(loop.STG_CARR_AID), (uint32_t)p->carr_aid));
    TRY(wr(dev, REG(loop.STG_CODE_AID), (uint32_t)p->code_aid));
  }
  if (groups & ACG_LOOP_GRP_OVR) {
    TRY(wr(dev, REG(loop.STG_CARR_OVR), p->carr_ovr));
    TRY(wr(dev, REG(loop.STG_CODE_OVR), p->code_ovr));
  }
  return ACG_OK;
}

static uint32_t loop_cmd(uint32_t chan, uint32_t op, uint32_t groups, uint32_t timing) {
  return FLD(ACG_LOOP__LOOP_CMD__CHANNEL, chan) | FLD(ACG_LOOP__LOOP_CMD__OP, op) |
         FLD(ACG_LOOP__LOOP_CMD__GRP_CTRL, (groups & ACG_LOOP_GRP_CTRL) != 0) |
         FLD(ACG_LOOP__LOOP_CMD__GRP_PROF, (groups & ACG_LOOP_GRP_PROF) != 0) |
         FLD(ACG_LOOP__LOOP_CMD__GRP_AID, (groups & ACG_LOOP_GRP_AID) != 0) |
         FLD(ACG_LOOP__LOOP_CMD__GRP_OVR, (groups & ACG_LOOP_GRP_OVR) != 0) |
         FLD(ACG_LOOP__LOOP_CMD__TIMING, timing);
}

int acg_loop_write(acg_dev_t *dev, uint32_t chan, const acg_loop_params_t *prm, uint32_t groups,
                   uint32_t timing, uint32_t at_epoch) {
  if (chan >= dev->num_channels || !(groups & ACG_LOOP_GRP_ALL) || timing > ACG_LOOP_TIMING_EPOCH)
    return ACG_EINVAL;
  if ((groups & ACG_LOOP_GRP_CTRL) &&
      (prm->fe >= dev->num_fingers || prm->fp >= dev->num_fingers || prm->fl >= dev->num_fingers))
    return ACG_EINVAL;
  TRY(loop_stage(dev, prm, groups));
  if (timing == ACG_LOOP_TIMING_EPOCH) TRY(wr(dev, REG(loop.STG_AT_EPOCH), at_epoch));
  return command(dev, REG(loop.LOOP_CMD), REG(loop.LOOP_CMD_STATUS),
                 loop_cmd(chan, ACG_LOOP_CMD_WRITE, groups & ACG_LOOP_GRP_ALL, timing));
}

int acg_loop_aiding(acg_dev_t *dev, uint32_t chan, int32_t carr_aid, int32_t code_aid,
                    uint32_t timing, uint32_t at_epoch) {
  acg_loop_params_t prm;
  memset(&prm, 0, sizeof(prm));
  prm.carr_aid = carr_aid;
  prm.code_aid = code_aid;
  return acg_loop_write(dev, chan, &prm, ACG_LOOP_GRP_AID, timing, at_epoch);
}

int acg_loop_override(acg_dev_t *dev, uint32_t chan, const acg_loop_params_t *prm, uint32_t on) {
  acg_loop_params_t p = *prm;
  p.override = on != 0;
  return acg_loop_write(dev, chan, &p, on ? (ACG_LOOP_GRP_CTRL | ACG_LOOP_GRP_OVR)
                                           : ACG_LOOP_GRP_CTRL,
                        ACG_LOOP_TIMING_NOW, 0);
}

int acg_loop_reset(acg_dev_t *dev, uint32_t chan) {
  if (chan >= dev->num_channels) return ACG_EINVAL;
  return command(dev, REG(loop.LOOP_CMD), REG(loop.LOOP_CMD_STATUS),
                 loop_cmd(chan, ACG_LOOP_CMD_RESET, 0, 0));
}

int acg_loop_set_write(acg_dev_t *dev, uint32_t set, const acg_coef_t coef[ACG_NUM_COEFS],
                       uint32_t mode) {
  uint32_t base = REG(loop.SET[0].COEF[0]) + set * SET_STRIDE;
  if (set >= LOOP_SETS_PER_BAND * dev->num_bands) return ACG_EINVAL;
  for (uint32_t k = 0; k < ACG_NUM_COEFS; k++) {
    if (coef[k].mant > 0xFFFFu || coef[k].shift > 63u) return ACG_EINVAL;
    TRY(wr(dev, base + 4u * k, FLD(ACG_COEF_SET__COEF__MANT, coef[k].mant) |
                                   FLD(ACG_COEF_SET__COEF__SHIFT, coef[k].shift)));
  }
  return wr(dev, REG(loop.SET[0].SET_MODE) + set * SET_STRIDE, mode & 3u);
}

/* ---- Lock unit ------------------------------------------------------------------------------ */
int acg_lock_write(acg_dev_t *dev, uint32_t chan, const acg_lock_params_t *p) {
  if (chan >= dev->num_channels) return ACG_EINVAL;
  TRY(wr(dev, REG(lock.STG_CTRL),
         FLD(ACG_LOCK__STG_CTRL__ENABLE, p->enable) | FLD(ACG_LOCK__STG_CTRL__FL_EN, p->fl_en) |
             FLD(ACG_LOCK__STG_CTRL__FL_AUTO, p->fl_auto) |
             FLD(ACG_LOCK__STG_CTRL__MODE, p->mode) | FLD(ACG_LOCK__STG_CTRL__FP, p->fp) |
             FLD(ACG_LOCK__STG_CTRL__PS, p->ps)));
  TRY(wr(dev, REG(lock.STG_SYM), FLD(ACG_LOCK__STG_SYM__WIN, p->win) |
                                     FLD(ACG_LOCK__STG_SYM__SYM_LEN, p->sym_len) |
                                     FLD(ACG_LOCK__STG_SYM__SYM_OFS, p->sym_ofs)));
  TRY(wr(dev, REG(lock.STG_CN0), FLD(ACG_LOCK__STG_CN0__CN0_OFS, p->cn0_ofs)));
  TRY(wr(dev, REG(lock.STG_CORR), (uint32_t)p->corr));
  return command(dev, REG(lock.LOCK_CMD), REG(lock.LOCK_CMD_STATUS),
                 FLD(ACG_LOCK__LOCK_CMD__CHANNEL, chan) |
                     FLD(ACG_LOCK__LOCK_CMD__OP, ACG_LOCK_CMD_WRITE));
}

int acg_lock_global(acg_dev_t *dev, uint32_t offset, uint32_t value) {
  if (offset < REG(lock.LOCK_K1) - REG(lock) || offset > REG(lock.LOCK_IRQ_MASK) - REG(lock))
    return ACG_EINVAL;
  return wr(dev, REG(lock) + offset, value);
}

/* ---- Rings and interrupts ------------------------------------------------------------------- */
int acg_ring_enable(acg_dev_t *dev, uint32_t ring, uint64_t base, uint32_t size_log2,
                    uint32_t coalesce, uint32_t timeout) {
  uint32_t status = 0;
  if (ring >= ACG_NUM_RINGS || (base & 0xFFFu) || (base >> 40) || size_log2 < 1u ||
      size_log2 > 16u || coalesce > 0xFFFFu)
    return ACG_EINVAL;
  TRY(wr(dev, RING_REG(ring, RING_STATUS), ACG_RING__RING_STATUS__REFUSED_bm));
  TRY(wr(dev, RING_REG(ring, RING_BASE_LO), (uint32_t)base));
  TRY(wr(dev, RING_REG(ring, RING_BASE_HI), (uint32_t)(base >> 32)));
  TRY(wr(dev, RING_REG(ring, RING_TIMEOUT), timeout));
  TRY(wr(dev, RING_REG(ring, RING_CTRL), FLD(ACG_RING__RING_CTRL__ENABLE, 1) |
                                             FLD(ACG_RING__RING_CTRL__SIZE, size_log2) |
                                             FLD(ACG_RING__RING_CTRL__COALESCE, coalesce)));
  /* Running from the third core cycle after the write; a refusal sets bit 2. */
  for (uint32_t k = 0; k <= dev->poll_limit; k++) {
    TRY(rd(dev, RING_REG(ring, RING_STATUS), &status));
    if (status & (ACG_RING__RING_STATUS__RUNNING_bm | ACG_RING__RING_STATUS__REFUSED_bm)) break;
    pause(dev);
  }
  if (!(status & ACG_RING__RING_STATUS__RUNNING_bm)) return ACG_EREFUSED;
  dev->ring[ring].base = base;
  dev->ring[ring].size_log2 = size_log2;
  dev->ring[ring].rd = 0;
  dev->ring[ring].enabled = 1;
  return ACG_OK;
}

int acg_ring_disable(acg_dev_t *dev, uint32_t ring) {
  if (ring >= ACG_NUM_RINGS) return ACG_EINVAL;
  dev->ring[ring].enabled = 0;
  return wr(dev, RING_REG(ring, RING_CTRL), 0);
}

int acg_ring_service(acg_dev_t *dev, uint32_t ring, acg_record_fn fn, void *arg) {
  acg_ring_t *r = &dev->ring[ring];
  uint8_t slot[ACG_SLOT_READ_MAX];
  uint32_t wr_idx = 0;
  int count = 0;
  if (ring >= ACG_NUM_RINGS || !r->enabled || !dev->bus.mem_read) return ACG_EINVAL;
  TRY(rd(dev, RING_REG(ring, RING_WR), &wr_idx));
  if (wr_idx - r->rd > (1u << r->size_log2)) return ACG_EINVAL;
  for (; r->rd != wr_idx; r->rd++, count++) {
    uint64_t addr = r->base + (uint64_t)(r->rd & ((1u << r->size_log2) - 1u)) * r->slot_bytes;
    uint32_t bytes = r->slot_bytes <= sizeof(slot) ? r->slot_bytes : (uint32_t)sizeof(slot);
    if (dev->bus.mem_read(dev->bus.ctx, addr, slot, bytes)) return ACG_EMEM;
    if (fn) fn(arg, ring, r->rd, addr, slot, bytes);
  }
  if (count) TRY(wr(dev, RING_REG(ring, RING_RD), r->rd));
  return count;
}

int acg_irq_enable(acg_dev_t *dev, uint32_t mask) {
  return wr(dev, REG(ident.IRQ_ENABLE), mask);
}

int acg_irq_service(acg_dev_t *dev, acg_record_fn fn, void *arg, uint32_t *status) {
  static const uint32_t ring_bits[ACG_NUM_RINGS] = {ACG_IDENT__IRQ_STATUS__RING_EPOCH_bm,
                                                    ACG_IDENT__IRQ_STATUS__RING_CORR_MAP_bm,
                                                    ACG_IDENT__IRQ_STATUS__RING_SNAPSHOT_bm};
  uint32_t pending = 0;
  int records = 0;
  TRY(rd(dev, REG(ident.IRQ_STATUS), &pending));
  /* Clear first: an event after the clear raises the interrupt again, so a record exposed
   * while the ring is being serviced is never left without one. */
  if (pending) TRY(wr(dev, REG(ident.IRQ_STATUS), pending));
  for (uint32_t r = 0; r < ACG_NUM_RINGS; r++) {
    if ((pending & ring_bits[r]) && dev->ring[r].enabled) {
      int n = acg_ring_service(dev, r, fn, arg);
      if (n < 0) return n;
      records += n;
    }
  }
  if (status) *status = pending;
  return records;
}

/* ---- Acquisition ---------------------------------------------------------------------------- */
/* Little-endian bit field of a record or descriptor. */
static void put_bits(uint8_t *buf, uint32_t lsb, uint32_t width, uint64_t value) {
  for (uint32_t k = 0; k < width; k++) {
    uint32_t bit = lsb + k;
    if ((value >> k) & 1u) {
      buf[bit / 8u] |= (uint8_t)(1u << (bit % 8u));
    } else {
      buf[bit / 8u] &= (uint8_t)~(1u << (bit % 8u));
    }
  }
}

static uint64_t get_bits(const uint8_t *buf, uint32_t lsb, uint32_t width) {
  uint64_t value = 0;
  for (uint32_t k = 0; k < width; k++) {
    uint32_t bit = lsb + k;
    value |= (uint64_t)((buf[bit / 8u] >> (bit % 8u)) & 1u) << k;
  }
  return value;
}

#define BEAT(n) ((n) * 128u)

void acg_acq_desc_pack(const acg_acq_desc_t *d, uint8_t out[ACG_DESC_BYTES]) {
  memset(out, 0, ACG_DESC_BYTES);
  put_bits(out, 0, 8, d->tag);
  put_bits(out, 8, 3, d->prio);
  put_bits(out, 12, 1, d->band);
  put_bits(out, 16, 2, d->rate);
  put_bits(out, 18, 2, d->groups);
  put_bits(out, 20, 1, d->map_dump);
  put_bits(out, 21, 1, d->bypass);
  put_bits(out, 22, 1, d->handover);
  put_bits(out, 24, 1, d->start_mode);
  put_bits(out, 32, 5, d->map_shift);
  put_bits(out, 48, 16, d->ncoh);
  put_bits(out, 64, 16, d->ncnc);
  put_bits(out, 80, 16, d->phase_count);
  put_bits(out, 96, 16, d->thr);
  put_bits(out, 112, 16, d->qthr);
  put_bits(out, BEAT(1), 48, d->start_idx);
  put_bits(out, BEAT(1) + 64, 32, (uint32_t)d->dopp_centre);
  put_bits(out, BEAT(1) + 96, 32, (uint32_t)d->dopp_step);
  put_bits(out, BEAT(2), 32, d->code_rate);
  put_bits(out, BEAT(2) + 32, 14, d->rho_chip);
  put_bits(out, BEAT(2) + 64, 32, d->rho_frac);
  for (uint32_t g = 0; g < 4u; g++) {
    const acg_acq_code_t *c = &d->code[g];
    uint32_t b = BEAT(3u + g);
    put_bits(out, b, 1, c->code_src);
    put_bits(out, b + 1, 1, c->boc_en);
    put_bits(out, b + 2, 2, c->templ);
    put_bits(out, b + 4, 5, c->mcode_slot);
    put_bits(out, b + 16, 14, c->code_len);
    put_bits(out, b + 32, 4, c->lfsr_a_len);
    put_bits(out, b + 36, 14, c->lfsr_a_taps);
    put_bits(out, b + 50, 14, c->lfsr_a_init);
    put_bits(out, b + 64, 14, c->lfsr_a_short);
    put_bits(out, b + 78, 4, c->lfsr_b_len);
    put_bits(out, b + 82, 14, c->lfsr_b_taps);
    put_bits(out, b + 96, 14, c->lfsr_b_init);
    /* A memory code's address overlays bits [103:64] (the A short cycle and the B fields). */
    if (c->code_src) put_bits(out, b + 64, 40, c->mcode_addr);
  }
}

static void peak_decode(const uint8_t *rec, uint32_t lsb, acg_acq_peak_t *p) {
  p->hyp = (uint32_t)get_bits(rec, lsb, 16);
  p->bin = (uint32_t)get_bits(rec, lsb + 16, 8);
  p->code = (uint32_t)get_bits(rec, lsb + 24, 8);
  p->amplitude = (uint32_t)get_bits(rec, lsb + 32, 32);
}

int acg_job_done_decode(const uint8_t *rec, uint32_t bytes, acg_job_done_t *o) {
  if (bytes < ACG_JOB_DONE_BYTES || get_bits(rec, 0, 8) != 0x04u) return ACG_EINVAL;
  memset(o, 0, sizeof(*o));
  o->tag = (uint32_t)get_bits(rec, 8, 8);
  o->status = (uint32_t)get_bits(rec, 16, 8);
  o->peaks = (uint32_t)get_bits(rec, 24, 8);
  o->ho_chan = (uint32_t)get_bits(rec, 32, 16);
  o->detected = (uint32_t)get_bits(rec, 48, 1);
  o->confirmed = (uint32_t)get_bits(rec, 49, 1);
  o->handed_over = (uint32_t)get_bits(rec, 50, 1);
  o->n0 = get_bits(rec, 64, 48);
  o->floor = (uint32_t)get_bits(rec, BEAT(1), 32);
  o->mac_cycles = (uint32_t)get_bits(rec, BEAT(1) + 32, 32);
  o->job_cycles = (uint32_t)get_bits(rec, BEAT(1) + 64, 32);
  o->conf_floor = (uint32_t)get_bits(rec, BEAT(1) + 96, 32);
  for (uint32_t k = 0; k < 8u; k++) peak_decode(rec, BEAT(2u + k), &o->peak[k]);
  peak_decode(rec, BEAT(10), &o->conf_peak);
  o->ho_start = get_bits(rec, BEAT(10) + 64, 48);
  return ACG_OK;
}

int acg_acq_enable(acg_dev_t *dev, uint64_t base, uint32_t size_log2) {
  uint32_t status = 0;
  if ((base & 0xFFFu) || (base >> 40) || size_log2 < 1u || size_log2 > 12u) return ACG_EINVAL;
  TRY(wr(dev, REG(acq.ACQ_STATUS), ACG_ACQ__ACQ_STATUS__REFUSED_bm));
  TRY(wr(dev, REG(acq.ACQ_BASE_LO), (uint32_t)base));
  TRY(wr(dev, REG(acq.ACQ_BASE_HI), (uint32_t)(base >> 32)));
  TRY(wr(dev, REG(acq.ACQ_SIZE), size_log2));
  TRY(wr(dev, REG(acq.ACQ_CTRL), FLD(ACG_ACQ__ACQ_CTRL__ENABLE, 1)));
  TRY(rd(dev, REG(acq.ACQ_STATUS), &status));
  if (!(status & ACG_ACQ__ACQ_STATUS__RUNNING_bm)) return ACG_EREFUSED;
  dev->acq_base = base;
  dev->acq_size_log2 = size_log2;
  dev->acq_head = 0;
  return ACG_OK;
}

int acg_acq_disable(acg_dev_t *dev) {
  dev->acq_size_log2 = 0;
  return wr(dev, REG(acq.ACQ_CTRL), 0);
}

int acg_acq_submit(acg_dev_t *dev, const acg_acq_desc_t *desc) {
  uint8_t buf[ACG_DESC_BYTES];
  uint32_t tail = 0;
  uint32_t slots = 1u << dev->acq_size_log2;
  uint64_t addr;
  if (!dev->acq_size_log2 || !dev->bus.mem_write) return ACG_EINVAL;
  /* A slot may be rewritten once TAIL has passed it. */
  TRY(rd(dev, REG(acq.ACQ_TAIL), &tail));
  if (dev->acq_head - tail >= slots) return ACG_EREFUSED;
  acg_acq_desc_pack(desc, buf);
  addr = dev->acq_base + (uint64_t)(dev->acq_head & (slots - 1u)) * ACG_DESC_BYTES;
  if (dev->bus.mem_write(dev->bus.ctx, addr, buf, ACG_DESC_BYTES)) return ACG_EMEM;
  dev->acq_head++;
  return wr(dev, REG(acq.ACQ_HEAD), dev->acq_head);
}

int acg_acq_pool(acg_dev_t *dev, const uint32_t *words, uint32_t count) {
  uint32_t n = dev->num_channels >= 32u ? dev->num_channels / 32u : 1u;
  if (count != n) return ACG_EINVAL;
  for (uint32_t w = 0; w < n; w++) TRY(wr(dev, REG(acq.ACQ_HO_POOL[0]) + 4u * w, words[w]));
  return ACG_OK;
}

int acg_acq_start_index(acg_dev_t *dev, uint32_t band, uint32_t samples, uint32_t margin,
                        uint64_t *start_idx) {
  uint64_t wr_idx = 0;
  uint64_t buffer = (uint64_t)8u << dev->sbuf_words_log2;  /* eight samples per word */
  if ((uint64_t)samples + margin > buffer) return ACG_EINVAL;
  TRY(acg_band_wr_idx(dev, band, &wr_idx));
  if (wr_idx < samples) return ACG_EINVAL;
  /* Every sample written already; the oldest is overwritten only after buffer - samples more
   * samples, of which margin are left for the job to wait in the queue. */
  *start_idx = wr_idx - samples;
  (void)margin;
  return ACG_OK;
}

/* ---- Acquisition result to tracking start --------------------------------------------------- */
static uint64_t phase_mod(int64_t phase, uint32_t code_len) {
  int64_t period = (int64_t)code_len << 32;
  int64_t p = phase % period;
  return (uint64_t)(p < 0 ? p + period : p);
}

/* (a b) mod m for m below 2^47, without a product wider than 64 bits. */
static uint64_t mulmod(uint64_t a, uint64_t b, uint64_t m) {
  uint64_t r = 0;
  a %= m;
  for (int k = 63; k >= 0; k--) {
    r = (r << 1) % m;
    if ((b >> k) & 1u) r = (r + a) % m;
  }
  return r;
}

uint64_t acg_acq_code_phase(const acg_acq_desc_t *d, uint32_t g, uint32_t gc_taps, uint64_t n0,
                            uint32_t hyp, uint64_t n) {
  uint32_t a = 4u >> d->rate;
  uint32_t code_len = d->code[g & 3u].code_len;
  uint64_t period = (uint64_t)code_len << 32;
  uint64_t rho = (((uint64_t)d->rho_chip << 32) | d->rho_frac) % period;
  /* (rho + (n - n0 + A (h - T + 1)) code_rate) mod (code_len 2^32) */
  int64_t offset = (int64_t)(n - n0) + (int64_t)a * ((int64_t)hyp - (int64_t)gc_taps + 1);
  uint64_t mag = mulmod((uint64_t)(offset < 0 ? -offset : offset), d->code_rate, period);
  uint64_t step = offset < 0 ? (period - mag) % period : mag;
  return (rho + step) % period;
}

uint32_t acg_acq_bin_rate(const acg_acq_desc_t *d, uint32_t doppler_bins, uint32_t bin) {
  int64_t k = (int64_t)bin - (int64_t)(doppler_bins / 2u);
  return (uint32_t)((int64_t)d->dopp_centre + k * (int64_t)d->dopp_step);
}

uint64_t acg_phase_from_prompt(uint64_t prompt_phase, uint32_t code_rate, uint32_t prompt_tap,
                               uint32_t tap_spacing, uint32_t code_len) {
  /* Tap j at sample n is r(n - j S): the earliest tap runs j S samples ahead of tap j. */
  uint64_t lead = (uint64_t)prompt_tap * (tap_spacing + 1u) * code_rate;
  return phase_mod((int64_t)(prompt_phase % ((uint64_t)code_len << 32)) +
                       (int64_t)(lead % ((uint64_t)code_len << 32)),
                   code_len);
}

uint64_t acg_phase_to_prompt(uint64_t tap0_phase, uint32_t code_rate, uint32_t prompt_tap,
                             uint32_t tap_spacing, uint32_t code_len) {
  uint64_t lead = (uint64_t)prompt_tap * (tap_spacing + 1u) * code_rate;
  return phase_mod((int64_t)(tap0_phase % ((uint64_t)code_len << 32)) -
                       (int64_t)(lead % ((uint64_t)code_len << 32)),
                   code_len);
}

int acg_acq_project(acg_dev_t *dev, const acg_acq_desc_t *desc, const acg_job_done_t *job,
                    uint32_t peak, uint32_t margin, uint32_t prompt_tap, uint32_t tap_spacing,
                    acg_chan_start_t *start, acg_chan_shadow_t *shadow) {
  uint64_t wr_idx = 0;
  uint64_t prompt;
  uint64_t tap0;
  const acg_acq_peak_t *p;
  uint32_t code_len;
  if (peak >= job->peaks || peak >= 8u) return ACG_EINVAL;
  p = &job->peak[peak];
  if (p->code >= (1u << desc->groups) || p->code > 3u) return ACG_EINVAL;
  code_len = desc->code[p->code].code_len;
  if (code_len == 0u) return ACG_EINVAL;
  TRY(acg_band_wr_idx(dev, desc->band, &wr_idx));
  memset(start, 0, sizeof(*start));
  start->start_idx = (wr_idx + margin) / LANE_GROUP * LANE_GROUP;
  prompt = acg_acq_code_phase(desc, p->code, 1u << dev->gc_taps_log2, job->n0, p->hyp,
                              start->start_idx);
  tap0 = acg_phase_from_prompt(prompt, desc->code_rate, prompt_tap, tap_spacing, code_len);
  start->code_chip = (uint32_t)(tap0 >> 32);
  start->code_frac = (uint32_t)tap0;
  shadow->code_rate = desc->code_rate;
  shadow->carr_rate = acg_acq_bin_rate(desc, dev->doppler_bins, p->bin);
  shadow->tap_spacing = tap_spacing;
  return ACG_OK;
}

/* ---- Snapshot capture ---------------------------------------------------------------------- */
#define SNAP_STICKY                                                                     \
  (ACG_SNAP__SNAP_STATUS__DONE_bm | ACG_SNAP__SNAP_STATUS__LOST_bm |                    \
   ACG_SNAP__SNAP_STATUS__REFUSED_bm | ACG_SNAP__SNAP_STATUS__BAND_STOPPED_bm |         \
   ACG_SNAP__SNAP_STATUS__ABORTED_bm)

int acg_snap_arm(acg_dev_t *dev, uint32_t band, uint32_t mode, uint32_t samples,
                 uint64_t start_idx, int32_t offset) {
  if (band >= dev->num_bands || mode > ACG_SNAP_MODE_STROBE || samples == 0u || (samples & 7u))
    return ACG_EINVAL;
  TRY(wr(dev, REG(snap.SNAP_CFG), FLD(ACG_SNAP__SNAP_CFG__BAND, band) |
                                      FLD(ACG_SNAP__SNAP_CFG__MODE, mode)));
  TRY(wr(dev, REG(snap.SNAP_LEN), samples));
  TRY(wr(dev, REG(snap.SNAP_START_LO), (uint32_t)start_idx));
  TRY(wr(dev, REG(snap.SNAP_START_HI),
         FLD(ACG_SNAP__SNAP_START_HI__VALUE, (uint32_t)(start_idx >> 32))));
  TRY(wr(dev, REG(snap.SNAP_OFFSET), (uint32_t)offset));
  /* An ARM while busy answers SLVERR and changes nothing. */
  return wr(dev, REG(snap.SNAP_CMD), FLD(ACG_SNAP__SNAP_CMD__ARM, 1)) == ACG_OK ? ACG_OK
                                                                               : ACG_EREFUSED;
}

int acg_snap_abort(acg_dev_t *dev) {
  return wr(dev, REG(snap.SNAP_CMD), FLD(ACG_SNAP__SNAP_CMD__ABORT, 1));
}

int acg_snap_status(acg_dev_t *dev, acg_snap_status_t *st) {
  uint32_t w = 0;
  uint32_t delivered = 0;
  uint64_t first = 0;
  TRY(rd(dev, REG(snap.SNAP_STATUS), &w));
  TRY(read48(dev, REG(snap.SNAP_FIRST_LO), &first));
  TRY(rd(dev, REG(snap.SNAP_DELIVERED), &delivered));
  st->busy = GET(ACG_SNAP__SNAP_STATUS__BUSY, w);
  st->waiting = GET(ACG_SNAP__SNAP_STATUS__WAITING, w);
  st->done = GET(ACG_SNAP__SNAP_STATUS__DONE, w);
  st->lost = GET(ACG_SNAP__SNAP_STATUS__LOST, w);
  st->refused = GET(ACG_SNAP__SNAP_STATUS__REFUSED, w);
  st->band_stopped = GET(ACG_SNAP__SNAP_STATUS__BAND_STOPPED, w);
  st->aborted = GET(ACG_SNAP__SNAP_STATUS__ABORTED, w);
  st->status = GET(ACG_SNAP__SNAP_STATUS__STATUS, w);
  st->seq = GET(ACG_SNAP__SNAP_STATUS__SEQ, w);
  st->first = first;
  st->delivered = delivered;
  return ACG_OK;
}

int acg_snap_wait(acg_dev_t *dev, acg_snap_status_t *st) {
  uint32_t w = 0;
  TRY(poll(dev, REG(snap.SNAP_STATUS), ACG_SNAP__SNAP_STATUS__BUSY_bm, 0, &w));
  TRY(acg_snap_status(dev, st));
  return wr(dev, REG(snap.SNAP_STATUS), w & SNAP_STICKY);
}

/* ---- Power control -------------------------------------------------------------------------- */
#define PWR_GATED_STRIDE ((uint32_t)sizeof(acg_pwr_gated_t))

int acg_pwr_status(acg_dev_t *dev, acg_pwr_status_t *st) {
  uint32_t w = 0;
  TRY(rd(dev, REG(pwr.PWR_STATUS), &w));
  TRY(rd(dev, REG(pwr.PWR_DRAIN_CYCLES), &st->drain_cycles));
  st->state = GET(ACG_PWR__PWR_STATUS__STATE, w);
  st->draining = GET(ACG_PWR__PWR_STATUS__DRAINING, w);
  st->deny_reason = GET(ACG_PWR__PWR_STATUS__DENY_REASON, w);
  st->acq_drained = GET(ACG_PWR__PWR_STATUS__ACQ_DRAINED, w);
  st->lanes_parked = GET(ACG_PWR__PWR_STATUS__LANES_PARKED, w);
  st->lock_loop_idle = GET(ACG_PWR__PWR_STATUS__LOCK_LOOP_IDLE, w);
  st->dma_drained = GET(ACG_PWR__PWR_STATUS__DMA_DRAINED, w);
  st->dma_drain_blocked = GET(ACG_PWR__PWR_STATUS__DMA_DRAIN_BLOCKED, w);
  st->snap_idle = GET(ACG_PWR__PWR_STATUS__SNAP_IDLE, w);
  st->accepted = GET(ACG_PWR__PWR_STATUS__ACCEPTED, w);
  st->denied = GET(ACG_PWR__PWR_STATUS__DENIED, w);
  return ACG_OK;
}

int acg_pwr_clear_events(acg_dev_t *dev) {
  return wr(dev, REG(pwr.PWR_STATUS),
            ACG_PWR__PWR_STATUS__ACCEPTED_bm | ACG_PWR__PWR_STATUS__DENIED_bm);
}

int acg_pwr_drain_limit(acg_dev_t *dev, uint32_t core_cycles) {
  return wr(dev, REG(pwr.PWR_DRAIN_LIMIT), core_cycles);
}

int acg_pwr_clock_gating(acg_dev_t *dev, uint32_t units) {
  uint32_t present = ACG_CG_BAND0 | ACG_CG_ACQ | ACG_CG_LOOP_LOCK | ACG_CG_DMA | ACG_CG_LANE0;
  if (dev->num_bands > 1u) present |= ACG_CG_BAND1;
  if (dev->num_lanes > 1u) present |= ACG_CG_LANE1;
  return wr(dev, REG(pwr.PWR_CG_EN), units & present);
}

int acg_pwr_counters(acg_dev_t *dev, uint64_t *cycles, uint64_t *gated, uint32_t clear) {
  TRY(read48(dev, REG(pwr.PWR_CYCLES_LO), cycles));
  for (uint32_t l = 0; l < dev->num_lanes; l++) {
    TRY(read48(dev, REG(pwr.PWR_GATED[0].LO) + l * PWR_GATED_STRIDE, &gated[l]));
  }
  return clear ? wr(dev, REG(pwr.PWR_CTRL), ACG_PWR__PWR_CTRL__CLEAR_bm) : ACG_OK;
}

int acg_pwr_stopped_channels(acg_dev_t *dev, uint32_t *words) {
  uint32_t n = dev->num_channels >= 32u ? dev->num_channels / 32u : 1u;
  for (uint32_t w = 0; w < n; w++) {
    TRY(rd(dev, REG(pwr.PWR_QSTOP[0]) + 4u * w, &words[w]));
    if (words[w]) TRY(wr(dev, REG(pwr.PWR_QSTOP[0]) + 4u * w, words[w]));
  }
  return ACG_OK;
}
