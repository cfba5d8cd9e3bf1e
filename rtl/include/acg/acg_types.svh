// Configuration-dependent interface types of Acadia-GNSS.
//
// `ACG_TYPEDEF_CORE(Cfg) declares, in the scope where it is expanded, every struct whose width
// depends on the configuration value Cfg (an acg_pkg::acg_cfg_t parameter). acg_top expands it
// once and passes the types to the units as type parameters; unit testbench harnesses expand it
// with the configuration they test. Field meanings: doc/architecture.rst and doc/formats.rst.
//
//   sample_t        one complex sample as stored in the band buffer (signed I and Q)
//   sbuf_word_t     eight samples, sample 0 (the oldest) in the least significant bits
//   fe_word_t       a front-end FIFO word: sbuf_word_t plus the start-of-stream marker
//   lane_group_t    the samples a lane consumes in one cycle, sample 0 the oldest
//   sbuf_rd_req_t   burst request to a sample-buffer read port
//   sbuf_rd_rsp_t   one lane group returned by a read port, with its status
//   band_status_t   write pointer and run state of a band buffer
//   slot_grant_t    scheduler -> lane: run channel chan from start_idx for up to max_groups
//   slot_done_t     lane -> scheduler: where the slot ended and why
//   epoch_out_t     lane -> loop engine and record path: one channel's closed epoch
//   chan_idx_t      global channel index; lane l serves the channels c with c mod num_lanes = l
//   host_cmd_t      register file -> scheduler: one host channel command with staging data
//   chan_ram_cmd_t  scheduler -> channel state RAM command port
//   chan_rdback_t   channel state RAM -> scheduler: context summary for a READ command
//   readback_t      scheduler -> register file: READ command result (READBACK registers)
//   loop_upd_t      loop engine -> channel state RAM: NCO words for boundary target_epoch
//   mcode_wr_t      register file -> code generators: 32 chips of a memory-code slot
//   lock_epoch_t    lock unit -> loop engine: one channel's closed epoch with its lock results
//   epoch_rec_in_t  epoch output plus loop and lock fields -> epoch-record assembly
//   rec_beat_t      one 128-bit record beat with its end-of-record marker -> a DMA ring
//   dma_rd_req_t    read client -> DMA manager: read 'beats' beats at addr (descriptor fetch)
//   dma_rd_rsp_t    DMA manager -> read client: one beat, its response code, last
`ifndef ACG_TYPES_SVH
`define ACG_TYPES_SVH

`define ACG_TYPEDEF_CORE(__cfg)                                                              \
  typedef struct packed {                                                                    \
    logic signed [(__cfg.sbuf_comp_bits)-1:0] i;                                              \
    logic signed [(__cfg.sbuf_comp_bits)-1:0] q;                                              \
  } sample_t;                                                                                \
  typedef sample_t [acg_pkg::SbufWordSamples-1:0] sbuf_word_t;                               \
  typedef struct packed {                                                                    \
    logic       sos;                                                                         \
    sbuf_word_t word;                                                                        \
  } fe_word_t;                                                                               \
  typedef sample_t [(__cfg.lane_samples)-1:0] lane_group_t;                                  \
  typedef struct packed {                                                                    \
    acg_pkg::sample_idx_t                start_idx;                                          \
    logic [acg_pkg::SlotGroupsWidth-1:0] num_groups;                                         \
    logic [acg_pkg::SbufTagWidth-1:0]    tag;                                                \
  } sbuf_rd_req_t;                                                                           \
  typedef struct packed {                                                                    \
    lane_group_t                   group;                                                    \
    acg_pkg::sbuf_status_e            status;                                                \
    logic [acg_pkg::SbufTagWidth-1:0] tag;                                                   \
    logic                             last;                                                  \
  } sbuf_rd_rsp_t;                                                                           \
  typedef struct packed {                                                                    \
    logic                 running;                                                           \
    acg_pkg::sample_idx_t wr_idx;                                                            \
  } band_status_t;                                                                           \
  typedef struct packed {                                                                    \
    logic [$clog2(__cfg.num_channels)-1:0]  chan;                                            \
    logic                                   first;  /* first slot after START */      \
    acg_pkg::sample_idx_t                   start_idx;                                       \
    logic [acg_pkg::SlotGroupsWidth-1:0]    max_groups;                                      \
  } slot_grant_t;                                                                            \
  typedef struct packed {                                                                    \
    logic [$clog2(__cfg.num_channels)-1:0]  chan;                                            \
    acg_pkg::sample_idx_t                   next_idx;                                        \
    logic                                   epoch_closed;                                    \
    logic                                   overrun;                                         \
    logic                                   cfg_error;                                       \
  } slot_done_t;                                                                             \
  typedef logic [$clog2(__cfg.num_channels)-1:0] chan_idx_t;                                 \
  typedef struct packed {                                                                    \
    acg_pkg::chan_cmd_op_e  op;                                                              \
    chan_idx_t              chan;                                                            \
    acg_pkg::chan_cfg_t     cfg;                                                             \
    acg_pkg::chan_start_t   start;                                                           \
    acg_pkg::chan_shadow_t  shadow;                                                          \
  } host_cmd_t;                                                                              \
  typedef struct packed {                                                                    \
    acg_pkg::chan_ram_op_e  op;                                                              \
    chan_idx_t              chan;                                                            \
    acg_pkg::chan_cfg_t     cfg;                                                             \
    acg_pkg::chan_start_t   start;                                                           \
    acg_pkg::chan_shadow_t  shadow;                                                          \
  } chan_ram_cmd_t;                                                                          \
  typedef struct packed {                                                                    \
    logic [acg_pkg::EpochIdxWidth-1:0]  epoch_idx;                                           \
    logic [acg_pkg::CodeChipWidth-1:0]  code_chip;                                           \
    logic [acg_pkg::CodeFracWidth-1:0]  code_frac;                                           \
    logic [acg_pkg::CarrPhaseWidth-1:0] carr_phase;                                          \
    logic [acg_pkg::CodeRateWidth-1:0]  code_rate;                                           \
    logic [acg_pkg::CarrRateWidth-1:0]  carr_rate;                                           \
  } chan_rdback_t;                                                                           \
  typedef struct packed {                                                                    \
    acg_pkg::chan_state_e               state;                                               \
    acg_pkg::sample_idx_t               next_idx;                                            \
    logic [31:0]                        late_count;                                          \
    chan_rdback_t                       ctx;                                                 \
  } readback_t;                                                                              \
  typedef struct packed {                                                                    \
    chan_idx_t                          chan;                                                \
    acg_pkg::chan_gen_t                 gen;   /* generation of the epoch it comes from */   \
    logic [acg_pkg::EpochIdxWidth-1:0]  target_epoch;                                        \
    logic [acg_pkg::CodeRateWidth-1:0]  code_rate;                                           \
    logic [acg_pkg::CarrRateWidth-1:0]  carr_rate;                                           \
  } loop_upd_t;                                                                              \
  typedef struct packed {                                                                    \
    logic [4:0]  slot;                                                                       \
    logic [6:0]  word;                                                                       \
    logic [31:0] chips;                                                                      \
  } mcode_wr_t;                                                                              \
  typedef struct packed {                                                                    \
    logic [acg_pkg::AxiDataWidth-1:0] data;                                                  \
    logic                             last;                                                  \
  } rec_beat_t;                                                                              \
  typedef struct packed {                                                                    \
    logic [acg_pkg::AxiAddrWidth-1:0] addr;                                                  \
    logic [7:0]                       beats;                                                 \
  } dma_rd_req_t;                                                                            \
  typedef struct packed {                                                                    \
    logic [acg_pkg::AxiDataWidth-1:0] data;                                                  \
    logic [1:0]                       resp;                                                  \
    logic                             last;                                                  \
  } dma_rd_rsp_t;                                                                            \
  typedef logic signed [acg_pkg::AccWidth-1:0] acc_t;                                        \
  typedef struct packed {                                                                    \
    logic [$clog2(__cfg.num_channels)-1:0]  chan;                                            \
    logic [0:0]                             band;                                            \
    acg_pkg::chan_gen_t                     gen;   /* run generation of the channel */       \
    logic [acg_pkg::EpochIdxWidth-1:0]      epoch_idx;                                       \
    acg_pkg::sample_idx_t                   start_idx;                                       \
    acg_pkg::sample_idx_t                   end_idx;                                         \
    acg_pkg::epoch_flags_t                  flags;                                           \
    logic [acg_pkg::CodeChipWidth-1:0]      code_chip;                                       \
    logic [acg_pkg::CodeFracWidth-1:0]      code_frac;                                       \
    logic [acg_pkg::CarrPhaseWidth-1:0]     carr_phase;                                      \
    logic [acg_pkg::CarrCycleWidth-1:0]     carr_cycles;                                     \
    logic [acg_pkg::CodeRateWidth-1:0]      code_rate;                                       \
    logic [acg_pkg::CarrRateWidth-1:0]      carr_rate;                                       \
    acc_t [(__cfg.num_fingers)-1:0]         acc_i;                                           \
    acc_t [(__cfg.num_fingers)-1:0]         acc_q;                                           \
  } epoch_out_t;                                                                             \
  typedef struct packed {                                                                    \
    epoch_out_t   epoch;                                                                     \
    logic [0:0]   band;                                                                      \
    logic [31:0]  pll_disc;                                                                  \
    logic [31:0]  fll_disc;                                                                  \
    logic [31:0]  dll_disc;                                                                  \
    acg_pkg::lock_info_t lock;                                                               \
  } epoch_rec_in_t;                                                                          \
  typedef struct packed {                                                                    \
    epoch_out_t          epoch;                                                              \
    acg_pkg::lock_info_t lock;                                                               \
  } lock_epoch_t;

`endif  // ACG_TYPES_SVH
