<!-- Generated from rtl/regs/acg_regs.rdl by rtl/regs/gen_regs.py (make regs); do not edit. -->

<!---
Markdown description for SystemRDL register map.

Don't override. Generated from: acg_regs
  - rtl/regs/acg_regs.rdl
-->

## acg_regs address map

- Absolute Address: 0x0
- Base Offset: 0x0
- Size: 0xD030

<p>AXI4-Lite subordinate, 32-bit registers in a 1 MiB window; address bits [19:12]
select a 4 KiB region, a region not listed answers SLVERR.</p>

|Offset|Identifier|             Name            |
|------|----------|-----------------------------|
|0x0000|   ident  |Identification and interrupts|
|0x1000|    fe    |       Front-end ports       |
|0x2000|   band   |            Bands            |
|0x3000|   chan   |       Channel commands      |
|0x4000|  profile |       Finger profiles       |
|0x5000|   mcode  |         Memory codes        |
|0x6000|   perf   |  Scheduler and performance  |
|0x7000|    pwr   |        Power control        |
|0x8000|    dma   |         Results DMA         |
|0xA000|   loop   |     Tracking-loop engine    |
|0xB000|   lock   |   Lock, C/N0 and bit sync   |
|0xC000|    acq   |         Acquisition         |
|0xD000|   snap   |       Snapshot capture      |

## ident address map

- Absolute Address: 0x0
- Base Offset: 0x0
- Size: 0x4C

<p>Identification, the configuration's counts, and the interrupt status, enable and
raw event registers.</p>

|Offset|Identifier|        Name        |
|------|----------|--------------------|
| 0x00 |    ID    |   Identification   |
| 0x04 |  VERSION |       Version      |
| 0x08 |   CFG0   |   Configuration 0  |
| 0x0C |   CFG1   |   Configuration 1  |
| 0x10 |   CFG2   |   Configuration 2  |
| 0x40 |IRQ_STATUS|  Interrupt status  |
| 0x44 |IRQ_ENABLE|  Interrupt enable  |
| 0x48 |  IRQ_RAW |Raw interrupt events|

### ID register

- Absolute Address: 0x0
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|   Reset  |Name|
|----|----------|------|----------|----|
|31:0|    id    |   r  |0x41434730|  — |

#### id field

<p>ASCII "ACG0"</p>

### VERSION register

- Absolute Address: 0x4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   minor  |   r  | 0x0 |  — |
|31:16|   major  |   r  | 0x1 |  — |

### CFG0 register

- Absolute Address: 0x8
- Base Offset: 0x8
- Size: 0x4

| Bits| Identifier|Access|Reset|Name|
|-----|-----------|------|-----|----|
| 7:0 | num_ports |   r  | 0x4 |  — |
| 15:8| num_bands |   r  | 0x2 |  — |
|23:16| num_lanes |   r  | 0x2 |  — |
|31:24|num_fingers|   r  | 0x8 |  — |

### CFG1 register

- Absolute Address: 0xC
- Base Offset: 0xC
- Size: 0x4

| Bits|  Identifier  |Access|Reset|Name|
|-----|--------------|------|-----|----|
| 15:0| num_channels |   r  | 0x80|  — |
|23:16| lane_samples |   r  | 0x8 |  — |
|31:24|sbuf_comp_bits|   r  | 0x5 |  — |

### CFG2 register

- Absolute Address: 0x10
- Base Offset: 0x10
- Size: 0x4

| Bits|   Identifier   |Access|Reset|Name|
|-----|----------------|------|-----|----|
| 7:0 | sbuf_words_log2|   r  | 0xD |  — |
| 15:8|   mcode_slots  |   r  | 0x10|  — |
|23:16|  num_profiles  |   r  | 0x8 |  — |
|31:24|port_sample_bits|   r  | 0x4 |  — |

### IRQ_STATUS register

- Absolute Address: 0x40
- Base Offset: 0x40
- Size: 0x4

<p>IRQ_RAW AND IRQ_ENABLE; writing one clears the bit of IRQ_RAW (an event
in the same cycle sets it anyway). irq_error_o is the OR of bits [7:0], irq_ring_o
of bits [15:8], irq_job_done_o bit 16, irq_lock_o bit 24.</p>

|Bits|  Identifier  |  Access |Reset|Name|
|----|--------------|---------|-----|----|
|  0 |   fe_error   |rw, woclr| 0x0 |  — |
|  1 | chan_overrun |rw, woclr| 0x0 |  — |
|  2 |chan_cfg_error|rw, woclr| 0x0 |  — |
|  3 |   dma_error  |rw, woclr| 0x0 |  — |
|  4 | band_refused |rw, woclr| 0x0 |  — |
|  5 |   acq_error  |rw, woclr| 0x0 |  — |
|  6 |  snap_error  |rw, woclr| 0x0 |  — |
|  8 |  ring_epoch  |rw, woclr| 0x0 |  — |
|  9 | ring_corr_map|rw, woclr| 0x0 |  — |
| 10 | ring_snapshot|rw, woclr| 0x0 |  — |
| 16 |   job_done   |rw, woclr| 0x0 |  — |
| 24 |  lock_change |rw, woclr| 0x0 |  — |

#### fe_error field

<p>FIFO overflow on any port</p>

#### chan_overrun field

<p>a channel stopped on buffer overrun</p>

#### chan_cfg_error field

<p>a channel configuration error</p>

#### dma_error field

<p>a ring stopped on an AXI error, or a read burst answered with an error</p>

#### band_refused field

<p>a band configuration was refused</p>

#### acq_error field

<p>the acquisition queue stopped on a read error</p>

#### snap_error field

<p>snapshot error (overrun, band stop or refusal)</p>

#### ring_epoch field

<p>epoch ring threshold</p>

#### ring_corr_map field

<p>correlation-map ring threshold</p>

#### ring_snapshot field

<p>snapshot ring threshold</p>

#### job_done field

<p>an acquisition job-done record was sent</p>

#### lock_change field

<p>lock change (the lock unit's LOCK_CHG)</p>

### IRQ_ENABLE register

- Absolute Address: 0x44
- Base Offset: 0x44
- Size: 0x4

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 |   fe_error   |  rw  | 0x0 |  — |
|  1 | chan_overrun |  rw  | 0x0 |  — |
|  2 |chan_cfg_error|  rw  | 0x0 |  — |
|  3 |   dma_error  |  rw  | 0x0 |  — |
|  4 | band_refused |  rw  | 0x0 |  — |
|  5 |   acq_error  |  rw  | 0x0 |  — |
|  6 |  snap_error  |  rw  | 0x0 |  — |
|  8 |  ring_epoch  |  rw  | 0x0 |  — |
|  9 | ring_corr_map|  rw  | 0x0 |  — |
| 10 | ring_snapshot|  rw  | 0x0 |  — |
| 16 |   job_done   |  rw  | 0x0 |  — |
| 24 |  lock_change |  rw  | 0x0 |  — |

#### fe_error field

<p>FIFO overflow on any port</p>

#### chan_overrun field

<p>a channel stopped on buffer overrun</p>

#### chan_cfg_error field

<p>a channel configuration error</p>

#### dma_error field

<p>a ring stopped on an AXI error, or a read burst answered with an error</p>

#### band_refused field

<p>a band configuration was refused</p>

#### acq_error field

<p>the acquisition queue stopped on a read error</p>

#### snap_error field

<p>snapshot error (overrun, band stop or refusal)</p>

#### ring_epoch field

<p>epoch ring threshold</p>

#### ring_corr_map field

<p>correlation-map ring threshold</p>

#### ring_snapshot field

<p>snapshot ring threshold</p>

#### job_done field

<p>an acquisition job-done record was sent</p>

#### lock_change field

<p>lock change (the lock unit's LOCK_CHG)</p>

### IRQ_RAW register

- Absolute Address: 0x48
- Base Offset: 0x48
- Size: 0x4

<p>Every event since it was last cleared through IRQ_STATUS, before enabling.</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 |   fe_error   |   r  | 0x0 |  — |
|  1 | chan_overrun |   r  | 0x0 |  — |
|  2 |chan_cfg_error|   r  | 0x0 |  — |
|  3 |   dma_error  |   r  | 0x0 |  — |
|  4 | band_refused |   r  | 0x0 |  — |
|  5 |   acq_error  |   r  | 0x0 |  — |
|  6 |  snap_error  |   r  | 0x0 |  — |
|  8 |  ring_epoch  |   r  | 0x0 |  — |
|  9 | ring_corr_map|   r  | 0x0 |  — |
| 10 | ring_snapshot|   r  | 0x0 |  — |
| 16 |   job_done   |   r  | 0x0 |  — |
| 24 |  lock_change |   r  | 0x0 |  — |

#### fe_error field

<p>FIFO overflow on any port</p>

#### chan_overrun field

<p>a channel stopped on buffer overrun</p>

#### chan_cfg_error field

<p>a channel configuration error</p>

#### dma_error field

<p>a ring stopped on an AXI error, or a read burst answered with an error</p>

#### band_refused field

<p>a band configuration was refused</p>

#### acq_error field

<p>the acquisition queue stopped on a read error</p>

#### snap_error field

<p>snapshot error (overrun, band stop or refusal)</p>

#### ring_epoch field

<p>epoch ring threshold</p>

#### ring_corr_map field

<p>correlation-map ring threshold</p>

#### ring_snapshot field

<p>snapshot ring threshold</p>

#### job_done field

<p>an acquisition job-done record was sent</p>

#### lock_change field

<p>lock change (the lock unit's LOCK_CHG)</p>

## fe register file

- Absolute Address: 0x1000
- Base Offset: 0x1000
- Size: 0x400

|Offset|Identifier|     Name     |
|------|----------|--------------|
| 0x000|  PORT[0] |Front-end port|
| 0x100|  PORT[1] |Front-end port|
| 0x200|  PORT[2] |Front-end port|
| 0x300|  PORT[3] |Front-end port|

## PORT register file

- Absolute Address: 0x1000
- Base Offset: 0x0
- Size: 0xC0
- Array Dimensions: [4]
- Array Stride: 0x100
- Total Size: 0x400

|Offset|   Identifier  |          Name         |
|------|---------------|-----------------------|
| 0x00 |     FE_CFG    |Front-end configuration|
| 0x04 |   FE_STATUS   |    Front-end status   |
| 0x08 |  BLANK_COUNT  |           —           |
| 0x0C |   DROP_COUNT  |           —           |
| 0x10 |TIME_CAPTURE_LO|           —           |
| 0x14 |TIME_CAPTURE_HI|           —           |
| 0x18 |  START_TAG_LO |           —           |
| 0x1C |  START_TAG_HI |           —           |
| 0x20 |    HIST_SEQ   |           —           |
| 0x40 |   HIST_I[0]   |           —           |
| 0x44 |   HIST_I[1]   |           —           |
| 0x48 |   HIST_I[2]   |           —           |
| 0x4C |   HIST_I[3]   |           —           |
| 0x50 |   HIST_I[4]   |           —           |
| 0x54 |   HIST_I[5]   |           —           |
| 0x58 |   HIST_I[6]   |           —           |
| 0x5C |   HIST_I[7]   |           —           |
| 0x60 |   HIST_I[8]   |           —           |
| 0x64 |   HIST_I[9]   |           —           |
| 0x68 |   HIST_I[10]  |           —           |
| 0x6C |   HIST_I[11]  |           —           |
| 0x70 |   HIST_I[12]  |           —           |
| 0x74 |   HIST_I[13]  |           —           |
| 0x78 |   HIST_I[14]  |           —           |
| 0x7C |   HIST_I[15]  |           —           |
| 0x80 |   HIST_Q[0]   |           —           |
| 0x84 |   HIST_Q[1]   |           —           |
| 0x88 |   HIST_Q[2]   |           —           |
| 0x8C |   HIST_Q[3]   |           —           |
| 0x90 |   HIST_Q[4]   |           —           |
| 0x94 |   HIST_Q[5]   |           —           |
| 0x98 |   HIST_Q[6]   |           —           |
| 0x9C |   HIST_Q[7]   |           —           |
| 0xA0 |   HIST_Q[8]   |           —           |
| 0xA4 |   HIST_Q[9]   |           —           |
| 0xA8 |   HIST_Q[10]  |           —           |
| 0xAC |   HIST_Q[11]  |           —           |
| 0xB0 |   HIST_Q[12]  |           —           |
| 0xB4 |   HIST_Q[13]  |           —           |
| 0xB8 |   HIST_Q[14]  |           —           |
| 0xBC |   HIST_Q[15]  |           —           |

### FE_CFG register

- Absolute Address: 0x1000
- Base Offset: 0x0
- Size: 0x4

<p>A configuration the band enable refuses (decimation code 7, histogram window code
above 12) leaves the band stopped with BAND_STATUS bit 1 set.</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |    fmt   |  rw  | 0x0 |  — |
| 3:1 |   decim  |  rw  | 0x0 |  — |
| 7:4 |   shift  |  rw  | 0x8 |  — |
| 11:8| blank_thr|  rw  | 0x0 |  — |
|19:12| blank_win|  rw  | 0x0 |  — |
|23:20| hist_win |  rw  | 0x0 |  — |

#### shift field

<p>output right shift of the filter (8 = unity gain)</p>

#### blank_thr field

<p>blanking threshold (0 = off)</p>

#### blank_win field

<p>blanking window, samples</p>

#### hist_win field

<p>histogram window n: 2^(8+n) samples, n &lt;= 12</p>

### FE_STATUS register

- Absolute Address: 0x1004
- Base Offset: 0x4
- Size: 0x4

|Bits|  Identifier |  Access |Reset|Name|
|----|-------------|---------|-----|----|
|  0 |   running   |    r    | 0x0 |  — |
|  1 |fifo_overflow|rw, woclr| 0x0 |  — |
|  2 |time_captured|rw, woclr| 0x0 |  — |
|  3 | capture_lost|rw, woclr| 0x0 |  — |
|  4 |  hist_hold  |    rw   | 0x0 |  — |

#### time_captured field

<p>a time-capture strobe was taken; writing one to bit 2 or 3 clears both</p>

#### capture_lost field

<p>a strobe came while a capture was held</p>

#### hist_hold field

<p>hold the readable histogram bank</p>

### BLANK_COUNT register

- Absolute Address: 0x1008
- Base Offset: 0x8
- Size: 0x4

<p>blanked samples since the band start, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### DROP_COUNT register

- Absolute Address: 0x100C
- Base Offset: 0xC
- Size: 0x4

<p>words dropped on FIFO overflow since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### TIME_CAPTURE_LO register

- Absolute Address: 0x1010
- Base Offset: 0x10
- Size: 0x4

<p>captured port count [31:0]; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### TIME_CAPTURE_HI register

- Absolute Address: 0x1014
- Base Offset: 0x14
- Size: 0x4

<p>captured port count [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### START_TAG_LO register

- Absolute Address: 0x1018
- Base Offset: 0x18
- Size: 0x4

<p>port count of band sample 0 [31:0]; the read captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### START_TAG_HI register

- Absolute Address: 0x101C
- Base Offset: 0x1C
- Size: 0x4

<p>port count of band sample 0 [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### HIST_SEQ register

- Absolute Address: 0x1020
- Base Offset: 0x20
- Size: 0x4

<p>completed-window sequence number</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1040
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1044
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1048
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x104C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1050
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1054
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1058
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x105C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1060
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1064
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1068
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x106C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1070
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1074
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1078
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x107C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1080
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1084
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1088
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x108C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1090
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1094
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1098
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x109C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10A0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10A4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10A8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10AC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10B0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10B4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10B8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x10BC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

## PORT register file

- Absolute Address: 0x1100
- Base Offset: 0x0
- Size: 0xC0
- Array Dimensions: [4]
- Array Stride: 0x100
- Total Size: 0x400

|Offset|   Identifier  |          Name         |
|------|---------------|-----------------------|
| 0x00 |     FE_CFG    |Front-end configuration|
| 0x04 |   FE_STATUS   |    Front-end status   |
| 0x08 |  BLANK_COUNT  |           —           |
| 0x0C |   DROP_COUNT  |           —           |
| 0x10 |TIME_CAPTURE_LO|           —           |
| 0x14 |TIME_CAPTURE_HI|           —           |
| 0x18 |  START_TAG_LO |           —           |
| 0x1C |  START_TAG_HI |           —           |
| 0x20 |    HIST_SEQ   |           —           |
| 0x40 |   HIST_I[0]   |           —           |
| 0x44 |   HIST_I[1]   |           —           |
| 0x48 |   HIST_I[2]   |           —           |
| 0x4C |   HIST_I[3]   |           —           |
| 0x50 |   HIST_I[4]   |           —           |
| 0x54 |   HIST_I[5]   |           —           |
| 0x58 |   HIST_I[6]   |           —           |
| 0x5C |   HIST_I[7]   |           —           |
| 0x60 |   HIST_I[8]   |           —           |
| 0x64 |   HIST_I[9]   |           —           |
| 0x68 |   HIST_I[10]  |           —           |
| 0x6C |   HIST_I[11]  |           —           |
| 0x70 |   HIST_I[12]  |           —           |
| 0x74 |   HIST_I[13]  |           —           |
| 0x78 |   HIST_I[14]  |           —           |
| 0x7C |   HIST_I[15]  |           —           |
| 0x80 |   HIST_Q[0]   |           —           |
| 0x84 |   HIST_Q[1]   |           —           |
| 0x88 |   HIST_Q[2]   |           —           |
| 0x8C |   HIST_Q[3]   |           —           |
| 0x90 |   HIST_Q[4]   |           —           |
| 0x94 |   HIST_Q[5]   |           —           |
| 0x98 |   HIST_Q[6]   |           —           |
| 0x9C |   HIST_Q[7]   |           —           |
| 0xA0 |   HIST_Q[8]   |           —           |
| 0xA4 |   HIST_Q[9]   |           —           |
| 0xA8 |   HIST_Q[10]  |           —           |
| 0xAC |   HIST_Q[11]  |           —           |
| 0xB0 |   HIST_Q[12]  |           —           |
| 0xB4 |   HIST_Q[13]  |           —           |
| 0xB8 |   HIST_Q[14]  |           —           |
| 0xBC |   HIST_Q[15]  |           —           |

### FE_CFG register

- Absolute Address: 0x1100
- Base Offset: 0x0
- Size: 0x4

<p>A configuration the band enable refuses (decimation code 7, histogram window code
above 12) leaves the band stopped with BAND_STATUS bit 1 set.</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |    fmt   |  rw  | 0x0 |  — |
| 3:1 |   decim  |  rw  | 0x0 |  — |
| 7:4 |   shift  |  rw  | 0x8 |  — |
| 11:8| blank_thr|  rw  | 0x0 |  — |
|19:12| blank_win|  rw  | 0x0 |  — |
|23:20| hist_win |  rw  | 0x0 |  — |

#### shift field

<p>output right shift of the filter (8 = unity gain)</p>

#### blank_thr field

<p>blanking threshold (0 = off)</p>

#### blank_win field

<p>blanking window, samples</p>

#### hist_win field

<p>histogram window n: 2^(8+n) samples, n &lt;= 12</p>

### FE_STATUS register

- Absolute Address: 0x1104
- Base Offset: 0x4
- Size: 0x4

|Bits|  Identifier |  Access |Reset|Name|
|----|-------------|---------|-----|----|
|  0 |   running   |    r    | 0x0 |  — |
|  1 |fifo_overflow|rw, woclr| 0x0 |  — |
|  2 |time_captured|rw, woclr| 0x0 |  — |
|  3 | capture_lost|rw, woclr| 0x0 |  — |
|  4 |  hist_hold  |    rw   | 0x0 |  — |

#### time_captured field

<p>a time-capture strobe was taken; writing one to bit 2 or 3 clears both</p>

#### capture_lost field

<p>a strobe came while a capture was held</p>

#### hist_hold field

<p>hold the readable histogram bank</p>

### BLANK_COUNT register

- Absolute Address: 0x1108
- Base Offset: 0x8
- Size: 0x4

<p>blanked samples since the band start, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### DROP_COUNT register

- Absolute Address: 0x110C
- Base Offset: 0xC
- Size: 0x4

<p>words dropped on FIFO overflow since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### TIME_CAPTURE_LO register

- Absolute Address: 0x1110
- Base Offset: 0x10
- Size: 0x4

<p>captured port count [31:0]; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### TIME_CAPTURE_HI register

- Absolute Address: 0x1114
- Base Offset: 0x14
- Size: 0x4

<p>captured port count [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### START_TAG_LO register

- Absolute Address: 0x1118
- Base Offset: 0x18
- Size: 0x4

<p>port count of band sample 0 [31:0]; the read captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### START_TAG_HI register

- Absolute Address: 0x111C
- Base Offset: 0x1C
- Size: 0x4

<p>port count of band sample 0 [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### HIST_SEQ register

- Absolute Address: 0x1120
- Base Offset: 0x20
- Size: 0x4

<p>completed-window sequence number</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1140
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1144
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1148
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x114C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1150
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1154
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1158
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x115C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1160
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1164
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1168
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x116C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1170
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1174
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1178
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x117C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1180
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1184
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1188
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x118C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1190
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1194
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1198
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x119C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11A0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11A4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11A8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11AC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11B0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11B4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11B8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x11BC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

## PORT register file

- Absolute Address: 0x1200
- Base Offset: 0x0
- Size: 0xC0
- Array Dimensions: [4]
- Array Stride: 0x100
- Total Size: 0x400

|Offset|   Identifier  |          Name         |
|------|---------------|-----------------------|
| 0x00 |     FE_CFG    |Front-end configuration|
| 0x04 |   FE_STATUS   |    Front-end status   |
| 0x08 |  BLANK_COUNT  |           —           |
| 0x0C |   DROP_COUNT  |           —           |
| 0x10 |TIME_CAPTURE_LO|           —           |
| 0x14 |TIME_CAPTURE_HI|           —           |
| 0x18 |  START_TAG_LO |           —           |
| 0x1C |  START_TAG_HI |           —           |
| 0x20 |    HIST_SEQ   |           —           |
| 0x40 |   HIST_I[0]   |           —           |
| 0x44 |   HIST_I[1]   |           —           |
| 0x48 |   HIST_I[2]   |           —           |
| 0x4C |   HIST_I[3]   |           —           |
| 0x50 |   HIST_I[4]   |           —           |
| 0x54 |   HIST_I[5]   |           —           |
| 0x58 |   HIST_I[6]   |           —           |
| 0x5C |   HIST_I[7]   |           —           |
| 0x60 |   HIST_I[8]   |           —           |
| 0x64 |   HIST_I[9]   |           —           |
| 0x68 |   HIST_I[10]  |           —           |
| 0x6C |   HIST_I[11]  |           —           |
| 0x70 |   HIST_I[12]  |           —           |
| 0x74 |   HIST_I[13]  |           —           |
| 0x78 |   HIST_I[14]  |           —           |
| 0x7C |   HIST_I[15]  |           —           |
| 0x80 |   HIST_Q[0]   |           —           |
| 0x84 |   HIST_Q[1]   |           —           |
| 0x88 |   HIST_Q[2]   |           —           |
| 0x8C |   HIST_Q[3]   |           —           |
| 0x90 |   HIST_Q[4]   |           —           |
| 0x94 |   HIST_Q[5]   |           —           |
| 0x98 |   HIST_Q[6]   |           —           |
| 0x9C |   HIST_Q[7]   |           —           |
| 0xA0 |   HIST_Q[8]   |           —           |
| 0xA4 |   HIST_Q[9]   |           —           |
| 0xA8 |   HIST_Q[10]  |           —           |
| 0xAC |   HIST_Q[11]  |           —           |
| 0xB0 |   HIST_Q[12]  |           —           |
| 0xB4 |   HIST_Q[13]  |           —           |
| 0xB8 |   HIST_Q[14]  |           —           |
| 0xBC |   HIST_Q[15]  |           —           |

### FE_CFG register

- Absolute Address: 0x1200
- Base Offset: 0x0
- Size: 0x4

<p>A configuration the band enable refuses (decimation code 7, histogram window code
above 12) leaves the band stopped with BAND_STATUS bit 1 set.</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |    fmt   |  rw  | 0x0 |  — |
| 3:1 |   decim  |  rw  | 0x0 |  — |
| 7:4 |   shift  |  rw  | 0x8 |  — |
| 11:8| blank_thr|  rw  | 0x0 |  — |
|19:12| blank_win|  rw  | 0x0 |  — |
|23:20| hist_win |  rw  | 0x0 |  — |

#### shift field

<p>output right shift of the filter (8 = unity gain)</p>

#### blank_thr field

<p>blanking threshold (0 = off)</p>

#### blank_win field

<p>blanking window, samples</p>

#### hist_win field

<p>histogram window n: 2^(8+n) samples, n &lt;= 12</p>

### FE_STATUS register

- Absolute Address: 0x1204
- Base Offset: 0x4
- Size: 0x4

|Bits|  Identifier |  Access |Reset|Name|
|----|-------------|---------|-----|----|
|  0 |   running   |    r    | 0x0 |  — |
|  1 |fifo_overflow|rw, woclr| 0x0 |  — |
|  2 |time_captured|rw, woclr| 0x0 |  — |
|  3 | capture_lost|rw, woclr| 0x0 |  — |
|  4 |  hist_hold  |    rw   | 0x0 |  — |

#### time_captured field

<p>a time-capture strobe was taken; writing one to bit 2 or 3 clears both</p>

#### capture_lost field

<p>a strobe came while a capture was held</p>

#### hist_hold field

<p>hold the readable histogram bank</p>

### BLANK_COUNT register

- Absolute Address: 0x1208
- Base Offset: 0x8
- Size: 0x4

<p>blanked samples since the band start, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### DROP_COUNT register

- Absolute Address: 0x120C
- Base Offset: 0xC
- Size: 0x4

<p>words dropped on FIFO overflow since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### TIME_CAPTURE_LO register

- Absolute Address: 0x1210
- Base Offset: 0x10
- Size: 0x4

<p>captured port count [31:0]; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### TIME_CAPTURE_HI register

- Absolute Address: 0x1214
- Base Offset: 0x14
- Size: 0x4

<p>captured port count [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### START_TAG_LO register

- Absolute Address: 0x1218
- Base Offset: 0x18
- Size: 0x4

<p>port count of band sample 0 [31:0]; the read captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### START_TAG_HI register

- Absolute Address: 0x121C
- Base Offset: 0x1C
- Size: 0x4

<p>port count of band sample 0 [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### HIST_SEQ register

- Absolute Address: 0x1220
- Base Offset: 0x20
- Size: 0x4

<p>completed-window sequence number</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1240
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1244
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1248
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x124C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1250
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1254
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1258
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x125C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1260
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1264
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1268
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x126C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1270
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1274
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1278
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x127C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1280
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1284
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1288
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x128C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1290
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1294
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1298
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x129C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12A0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12A4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12A8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12AC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12B0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12B4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12B8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x12BC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

## PORT register file

- Absolute Address: 0x1300
- Base Offset: 0x0
- Size: 0xC0
- Array Dimensions: [4]
- Array Stride: 0x100
- Total Size: 0x400

|Offset|   Identifier  |          Name         |
|------|---------------|-----------------------|
| 0x00 |     FE_CFG    |Front-end configuration|
| 0x04 |   FE_STATUS   |    Front-end status   |
| 0x08 |  BLANK_COUNT  |           —           |
| 0x0C |   DROP_COUNT  |           —           |
| 0x10 |TIME_CAPTURE_LO|           —           |
| 0x14 |TIME_CAPTURE_HI|           —           |
| 0x18 |  START_TAG_LO |           —           |
| 0x1C |  START_TAG_HI |           —           |
| 0x20 |    HIST_SEQ   |           —           |
| 0x40 |   HIST_I[0]   |           —           |
| 0x44 |   HIST_I[1]   |           —           |
| 0x48 |   HIST_I[2]   |           —           |
| 0x4C |   HIST_I[3]   |           —           |
| 0x50 |   HIST_I[4]   |           —           |
| 0x54 |   HIST_I[5]   |           —           |
| 0x58 |   HIST_I[6]   |           —           |
| 0x5C |   HIST_I[7]   |           —           |
| 0x60 |   HIST_I[8]   |           —           |
| 0x64 |   HIST_I[9]   |           —           |
| 0x68 |   HIST_I[10]  |           —           |
| 0x6C |   HIST_I[11]  |           —           |
| 0x70 |   HIST_I[12]  |           —           |
| 0x74 |   HIST_I[13]  |           —           |
| 0x78 |   HIST_I[14]  |           —           |
| 0x7C |   HIST_I[15]  |           —           |
| 0x80 |   HIST_Q[0]   |           —           |
| 0x84 |   HIST_Q[1]   |           —           |
| 0x88 |   HIST_Q[2]   |           —           |
| 0x8C |   HIST_Q[3]   |           —           |
| 0x90 |   HIST_Q[4]   |           —           |
| 0x94 |   HIST_Q[5]   |           —           |
| 0x98 |   HIST_Q[6]   |           —           |
| 0x9C |   HIST_Q[7]   |           —           |
| 0xA0 |   HIST_Q[8]   |           —           |
| 0xA4 |   HIST_Q[9]   |           —           |
| 0xA8 |   HIST_Q[10]  |           —           |
| 0xAC |   HIST_Q[11]  |           —           |
| 0xB0 |   HIST_Q[12]  |           —           |
| 0xB4 |   HIST_Q[13]  |           —           |
| 0xB8 |   HIST_Q[14]  |           —           |
| 0xBC |   HIST_Q[15]  |           —           |

### FE_CFG register

- Absolute Address: 0x1300
- Base Offset: 0x0
- Size: 0x4

<p>A configuration the band enable refuses (decimation code 7, histogram window code
above 12) leaves the band stopped with BAND_STATUS bit 1 set.</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |    fmt   |  rw  | 0x0 |  — |
| 3:1 |   decim  |  rw  | 0x0 |  — |
| 7:4 |   shift  |  rw  | 0x8 |  — |
| 11:8| blank_thr|  rw  | 0x0 |  — |
|19:12| blank_win|  rw  | 0x0 |  — |
|23:20| hist_win |  rw  | 0x0 |  — |

#### shift field

<p>output right shift of the filter (8 = unity gain)</p>

#### blank_thr field

<p>blanking threshold (0 = off)</p>

#### blank_win field

<p>blanking window, samples</p>

#### hist_win field

<p>histogram window n: 2^(8+n) samples, n &lt;= 12</p>

### FE_STATUS register

- Absolute Address: 0x1304
- Base Offset: 0x4
- Size: 0x4

|Bits|  Identifier |  Access |Reset|Name|
|----|-------------|---------|-----|----|
|  0 |   running   |    r    | 0x0 |  — |
|  1 |fifo_overflow|rw, woclr| 0x0 |  — |
|  2 |time_captured|rw, woclr| 0x0 |  — |
|  3 | capture_lost|rw, woclr| 0x0 |  — |
|  4 |  hist_hold  |    rw   | 0x0 |  — |

#### time_captured field

<p>a time-capture strobe was taken; writing one to bit 2 or 3 clears both</p>

#### capture_lost field

<p>a strobe came while a capture was held</p>

#### hist_hold field

<p>hold the readable histogram bank</p>

### BLANK_COUNT register

- Absolute Address: 0x1308
- Base Offset: 0x8
- Size: 0x4

<p>blanked samples since the band start, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### DROP_COUNT register

- Absolute Address: 0x130C
- Base Offset: 0xC
- Size: 0x4

<p>words dropped on FIFO overflow since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### TIME_CAPTURE_LO register

- Absolute Address: 0x1310
- Base Offset: 0x10
- Size: 0x4

<p>captured port count [31:0]; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### TIME_CAPTURE_HI register

- Absolute Address: 0x1314
- Base Offset: 0x14
- Size: 0x4

<p>captured port count [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### START_TAG_LO register

- Absolute Address: 0x1318
- Base Offset: 0x18
- Size: 0x4

<p>port count of band sample 0 [31:0]; the read captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### START_TAG_HI register

- Absolute Address: 0x131C
- Base Offset: 0x1C
- Size: 0x4

<p>port count of band sample 0 [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

### HIST_SEQ register

- Absolute Address: 0x1320
- Base Offset: 0x20
- Size: 0x4

<p>completed-window sequence number</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1340
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1344
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1348
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x134C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1350
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1354
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1358
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x135C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1360
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1364
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1368
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x136C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1370
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1374
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x1378
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_I register

- Absolute Address: 0x137C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>I count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1380
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1384
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1388
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x138C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1390
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1394
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x1398
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x139C
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13A0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13A4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13A8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13AC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13B0
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13B4
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13B8
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HIST_Q register

- Absolute Address: 0x13BC
- Base Offset: 0x80
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>Q count of bin k in the readable bank</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

## band register file

- Absolute Address: 0x2000
- Base Offset: 0x2000
- Size: 0x80

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  BAND[0] |Band|
| 0x40 |  BAND[1] |Band|

## BAND register file

- Absolute Address: 0x2000
- Base Offset: 0x0
- Size: 0x10
- Array Dimensions: [2]
- Array Stride: 0x40
- Total Size: 0x80

|Offset| Identifier|    Name    |
|------|-----------|------------|
|  0x0 | BAND_CTRL |Band control|
|  0x4 |BAND_STATUS| Band status|
|  0x8 | WR_IDX_LO |      —     |
|  0xC | WR_IDX_HI |      —     |

### BAND_CTRL register

- Absolute Address: 0x2000
- Base Offset: 0x0
- Size: 0x4

<p>Writing enable 0 -&gt; 1 checks the configuration and starts the band or refuses;
1 -&gt; 0 stops it; rewriting while running changes nothing.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |  enable  |  rw  | 0x0 |  — |
| 5:4|   port   |  rw  | 0x0 |  — |

#### port field

<p>source port</p>

### BAND_STATUS register

- Absolute Address: 0x2004
- Base Offset: 0x4
- Size: 0x4

<p>The stop causes of band_stop_e that are kept: BandStopOverflow in bit 2,
BandStopPortReset in bit 3, BandStopQuiesce in bit 4.</p>

|Bits|   Identifier  |  Access |Reset|Name|
|----|---------------|---------|-----|----|
|  0 |    running    |    r    | 0x0 |  — |
|  1 |  cfg_refused  |rw, woclr| 0x0 |  — |
|  2 | overflow_stop |rw, woclr| 0x0 |  — |
|  3 |port_reset_stop|rw, woclr| 0x0 |  — |
|  4 |  quiesce_stop |rw, woclr| 0x0 |  — |

#### overflow_stop field

<p>stopped by a FIFO overflow (BandStopOverflow)</p>

#### port_reset_stop field

<p>stopped by a reset of its port (BandStopPortReset)</p>

#### quiesce_stop field

<p>stopped by an accepted quiesce (BandStopQuiesce)</p>

### WR_IDX_LO register

- Absolute Address: 0x2008
- Base Offset: 0x8
- Size: 0x4

<p>write index [31:0], samples; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### WR_IDX_HI register

- Absolute Address: 0x200C
- Base Offset: 0xC
- Size: 0x4

<p>write index [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

## BAND register file

- Absolute Address: 0x2040
- Base Offset: 0x0
- Size: 0x10
- Array Dimensions: [2]
- Array Stride: 0x40
- Total Size: 0x80

|Offset| Identifier|    Name    |
|------|-----------|------------|
|  0x0 | BAND_CTRL |Band control|
|  0x4 |BAND_STATUS| Band status|
|  0x8 | WR_IDX_LO |      —     |
|  0xC | WR_IDX_HI |      —     |

### BAND_CTRL register

- Absolute Address: 0x2040
- Base Offset: 0x0
- Size: 0x4

<p>Writing enable 0 -&gt; 1 checks the configuration and starts the band or refuses;
1 -&gt; 0 stops it; rewriting while running changes nothing.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |  enable  |  rw  | 0x0 |  — |
| 5:4|   port   |  rw  | 0x0 |  — |

#### port field

<p>source port</p>

### BAND_STATUS register

- Absolute Address: 0x2044
- Base Offset: 0x4
- Size: 0x4

<p>The stop causes of band_stop_e that are kept: BandStopOverflow in bit 2,
BandStopPortReset in bit 3, BandStopQuiesce in bit 4.</p>

|Bits|   Identifier  |  Access |Reset|Name|
|----|---------------|---------|-----|----|
|  0 |    running    |    r    | 0x0 |  — |
|  1 |  cfg_refused  |rw, woclr| 0x0 |  — |
|  2 | overflow_stop |rw, woclr| 0x0 |  — |
|  3 |port_reset_stop|rw, woclr| 0x0 |  — |
|  4 |  quiesce_stop |rw, woclr| 0x0 |  — |

#### overflow_stop field

<p>stopped by a FIFO overflow (BandStopOverflow)</p>

#### port_reset_stop field

<p>stopped by a reset of its port (BandStopPortReset)</p>

#### quiesce_stop field

<p>stopped by an accepted quiesce (BandStopQuiesce)</p>

### WR_IDX_LO register

- Absolute Address: 0x2048
- Base Offset: 0x8
- Size: 0x4

<p>write index [31:0], samples; the read captures [47:32] for the HI read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### WR_IDX_HI register

- Absolute Address: 0x204C
- Base Offset: 0xC
- Size: 0x4

<p>write index [47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  | 0x0 |  — |

## chan address map

- Absolute Address: 0x3000
- Base Offset: 0x3000
- Size: 0x140

<p>Channels are programmed indirectly: the host fills the staging registers, then
writes CHAN_CMD naming the channel. One command runs at a time.</p>

|Offset|   Identifier  |          Name         |
|------|---------------|-----------------------|
| 0x000|    CHAN_CMD   |    Channel command    |
| 0x004|CHAN_CMD_STATUS|           —           |
| 0x010|    STG_CFG0   |Staging configuration 0|
| 0x014|    STG_CFG1   |Staging configuration 1|
| 0x018|    STG_CFG2   |Staging configuration 2|
| 0x01C|    STG_CFG3   |Staging configuration 3|
| 0x020|    STG_CFG4   |           —           |
| 0x024|    STG_CFG5   |           —           |
| 0x028|    STG_CFG6   |           —           |
| 0x02C|    STG_CFG7   |           —           |
| 0x040|   STG_START0  |           —           |
| 0x044|   STG_START1  |           —           |
| 0x048|   STG_START2  |           —           |
| 0x04C|   STG_START3  |           —           |
| 0x050|   STG_START4  |           —           |
| 0x060|  STG_SHADOW0  |           —           |
| 0x064|  STG_SHADOW1  |           —           |
| 0x068|  STG_SHADOW2  |           —           |
| 0x080|   READBACK0   |      Read-back 0      |
| 0x084|   READBACK1   |           —           |
| 0x088|   READBACK2   |           —           |
| 0x08C|   READBACK3   |           —           |
| 0x090|   READBACK4   |           —           |
| 0x094|   READBACK5   |           —           |
| 0x098|   READBACK6   |           —           |
| 0x09C|   READBACK7   |           —           |
| 0x0A0|   READBACK8   |           —           |
| 0x0A4|   READBACK9   |           —           |
| 0x100| CHAN_STATE[0] |     Channel states    |
| 0x104| CHAN_STATE[1] |     Channel states    |
| 0x108| CHAN_STATE[2] |     Channel states    |
| 0x10C| CHAN_STATE[3] |     Channel states    |
| 0x110| CHAN_STATE[4] |     Channel states    |
| 0x114| CHAN_STATE[5] |     Channel states    |
| 0x118| CHAN_STATE[6] |     Channel states    |
| 0x11C| CHAN_STATE[7] |     Channel states    |
| 0x120| CHAN_STATE[8] |     Channel states    |
| 0x124| CHAN_STATE[9] |     Channel states    |
| 0x128| CHAN_STATE[10]|     Channel states    |
| 0x12C| CHAN_STATE[11]|     Channel states    |
| 0x130| CHAN_STATE[12]|     Channel states    |
| 0x134| CHAN_STATE[13]|     Channel states    |
| 0x138| CHAN_STATE[14]|     Channel states    |
| 0x13C| CHAN_STATE[15]|     Channel states    |

### CHAN_CMD register

- Absolute Address: 0x3000
- Base Offset: 0x0
- Size: 0x4

<p>Refused (CHAN_CMD_STATUS.refused, nothing changes): a write while busy, an unknown
operation, a channel beyond num_channels, START on a channel that is not idle,
overrun or in configuration error, SHADOW on a channel not running or starting.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  channel |   w  |  —  |  — |
|11:8|    op    |   w  |  —  |  — |

### CHAN_CMD_STATUS register

- Absolute Address: 0x3004
- Base Offset: 0x4
- Size: 0x4

<p>Status of the last command: busy from an accepted command until it has taken
effect; refused or done for the last command.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   busy   |   r  | 0x0 |  — |
|  1 |  refused |   r  | 0x0 |  — |
|  2 |   done   |   r  | 0x0 |  — |

### STG_CFG0 register

- Absolute Address: 0x3010
- Base Offset: 0x10
- Size: 0x4

| Bits|  Identifier |Access|Reset|Name|
|-----|-------------|------|-----|----|
| 13:0|   code_len  |  rw  | 0x0 |  — |
|17:14|  lfsr_a_len |  rw  | 0x0 |  — |
|21:18|  lfsr_b_len |  rw  | 0x0 |  — |
|  22 |    boc_en   |  rw  | 0x0 |  — |
|  23 | loop_closed |  rw  | 0x0 |  — |
|31:24|epoch_periods|  rw  | 0x0 |  — |

### STG_CFG1 register

- Absolute Address: 0x3014
- Base Offset: 0x14
- Size: 0x4

| Bits| Identifier|Access|Reset|Name|
|-----|-----------|------|-----|----|
| 13:0|lfsr_a_taps|  rw  | 0x0 |  — |
|27:14|lfsr_a_init|  rw  | 0x0 |  — |

### STG_CFG2 register

- Absolute Address: 0x3018
- Base Offset: 0x18
- Size: 0x4

| Bits| Identifier|Access|Reset|Name|
|-----|-----------|------|-----|----|
| 13:0|lfsr_b_taps|  rw  | 0x0 |  — |
|27:14|lfsr_b_init|  rw  | 0x0 |  — |

### STG_CFG3 register

- Absolute Address: 0x301C
- Base Offset: 0x1C
- Size: 0x4

| Bits| Identifier |Access|Reset|Name|
|-----|------------|------|-----|----|
| 13:0|lfsr_a_short|  rw  | 0x0 |  — |
|21:14|   sec_len  |  rw  | 0x0 |  — |
|  22 |    band    |  rw  | 0x0 |  — |
|  23 |  code_src  |  rw  | 0x0 |  — |
|28:24| mcode_slot |  rw  | 0x0 |  — |

### STG_CFG4 register

- Absolute Address: 0x3020
- Base Offset: 0x20
- Size: 0x4

<p>sec_code[31:0]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CFG5 register

- Absolute Address: 0x3024
- Base Offset: 0x24
- Size: 0x4

<p>sec_code[63:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CFG6 register

- Absolute Address: 0x3028
- Base Offset: 0x28
- Size: 0x4

<p>sec_code[95:64]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CFG7 register

- Absolute Address: 0x302C
- Base Offset: 0x2C
- Size: 0x4

<p>sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_START0 register

- Absolute Address: 0x3040
- Base Offset: 0x40
- Size: 0x4

<p>start_idx[31:0]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_START1 register

- Absolute Address: 0x3044
- Base Offset: 0x44
- Size: 0x4

<p>start_idx[47:32]</p>

|Bits| Identifier |Access|Reset|Name|
|----|------------|------|-----|----|
|15:0|start_idx_hi|  rw  | 0x0 |  — |

### STG_START2 register

- Absolute Address: 0x3048
- Base Offset: 0x48
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 13:0| code_chip|  rw  | 0x0 |  — |
|20:14|  sec_idx |  rw  | 0x0 |  — |
|28:21|period_idx|  rw  | 0x0 |  — |

### STG_START3 register

- Absolute Address: 0x304C
- Base Offset: 0x4C
- Size: 0x4

<p>code_frac</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_START4 register

- Absolute Address: 0x3050
- Base Offset: 0x50
- Size: 0x4

<p>carr_phase</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_SHADOW0 register

- Absolute Address: 0x3060
- Base Offset: 0x60
- Size: 0x4

<p>code_rate, chips per sample x 2^32</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_SHADOW1 register

- Absolute Address: 0x3064
- Base Offset: 0x64
- Size: 0x4

<p>carr_rate, cycles per sample x 2^32 (signed)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_SHADOW2 register

- Absolute Address: 0x3068
- Base Offset: 0x68
- Size: 0x4

|Bits| Identifier|Access|Reset|Name|
|----|-----------|------|-----|----|
| 2:0|  profile  |  rw  | 0x0 |  — |
| 5:4|tap_spacing|  rw  | 0x0 |  — |

### READBACK0 register

- Absolute Address: 0x3080
- Base Offset: 0x80
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 2:0|   state  |   r  |  —  |  — |

### READBACK1 register

- Absolute Address: 0x3084
- Base Offset: 0x84
- Size: 0x4

<p>epoch index of the open epoch</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK2 register

- Absolute Address: 0x3088
- Base Offset: 0x88
- Size: 0x4

<p>next read index [31:0]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK3 register

- Absolute Address: 0x308C
- Base Offset: 0x8C
- Size: 0x4

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|15:0|next_rd_idx_hi|   r  |  —  |  — |

### READBACK4 register

- Absolute Address: 0x3090
- Base Offset: 0x90
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|13:0| code_chip|   r  |  —  |  — |

### READBACK5 register

- Absolute Address: 0x3094
- Base Offset: 0x94
- Size: 0x4

<p>code fraction</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK6 register

- Absolute Address: 0x3098
- Base Offset: 0x98
- Size: 0x4

<p>carrier phase</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK7 register

- Absolute Address: 0x309C
- Base Offset: 0x9C
- Size: 0x4

<p>code rate</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK8 register

- Absolute Address: 0x30A0
- Base Offset: 0xA0
- Size: 0x4

<p>carrier rate</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### READBACK9 register

- Absolute Address: 0x30A4
- Base Offset: 0xA4
- Size: 0x4

<p>late-update count</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### CHAN_STATE register

- Absolute Address: 0x3100
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3104
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3108
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x310C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3110
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3114
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3118
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x311C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3120
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3124
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3128
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x312C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3130
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3134
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x3138
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

### CHAN_STATE register

- Absolute Address: 0x313C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>State of channels 8w .. 8w+7, four bits each, channel 8w in [3:0].</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 3:0 |    ch0   |   r  | 0x0 |  — |
| 7:4 |    ch1   |   r  | 0x0 |  — |
| 11:8|    ch2   |   r  | 0x0 |  — |
|15:12|    ch3   |   r  | 0x0 |  — |
|19:16|    ch4   |   r  | 0x0 |  — |
|23:20|    ch5   |   r  | 0x0 |  — |
|27:24|    ch6   |   r  | 0x0 |  — |
|31:28|    ch7   |   r  | 0x0 |  — |

## profile register file

- Absolute Address: 0x4000
- Base Offset: 0x4000
- Size: 0x200

<p>Profile changes take effect at once for every channel using the profile.</p>

|Offset|Identifier|     Name     |
|------|----------|--------------|
| 0x000|PROFILE[0]|Finger profile|
| 0x040|PROFILE[1]|Finger profile|
| 0x080|PROFILE[2]|Finger profile|
| 0x0C0|PROFILE[3]|Finger profile|
| 0x100|PROFILE[4]|Finger profile|
| 0x140|PROFILE[5]|Finger profile|
| 0x180|PROFILE[6]|Finger profile|
| 0x1C0|PROFILE[7]|Finger profile|

## PROFILE register file

- Absolute Address: 0x4000
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4000
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4000
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4004
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4008
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4008
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x400C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4010
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4010
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4014
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4018
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4018
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x401C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4020
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4020
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4024
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4028
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4028
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x402C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4030
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4030
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4034
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4038
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4038
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x403C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x4040
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4040
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4040
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4044
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4048
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4048
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x404C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4050
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4050
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4054
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4058
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4058
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x405C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4060
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4060
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4064
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4068
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4068
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x406C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4070
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4070
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4074
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4078
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4078
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x407C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x4080
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4080
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4080
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4084
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4088
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4088
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x408C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4090
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4090
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4094
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4098
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4098
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x409C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40A0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40A0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40A4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40A8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40A8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40AC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40B0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40B0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40B4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40B8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40B8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40BC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x40C0
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x40C0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40C0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40C4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40C8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40C8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40CC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40D0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40D0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40D4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40D8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40D8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40DC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40E0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40E0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40E4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40E8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40E8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40EC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40F0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40F0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40F4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x40F8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x40F8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x40FC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x4100
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4100
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4100
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4104
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4108
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4108
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x410C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4110
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4110
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4114
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4118
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4118
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x411C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4120
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4120
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4124
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4128
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4128
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x412C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4130
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4130
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4134
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4138
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4138
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x413C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x4140
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4140
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4140
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4144
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4148
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4148
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x414C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4150
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4150
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4154
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4158
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4158
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x415C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4160
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4160
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4164
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4168
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4168
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x416C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4170
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4170
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4174
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4178
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4178
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x417C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x4180
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x4180
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4180
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4184
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4188
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4188
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x418C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4190
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4190
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x4194
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x4198
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x4198
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x419C
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41A0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41A0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41A4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41A8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41A8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41AC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41B0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41B0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41B4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41B8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41B8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41BC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## PROFILE register file

- Absolute Address: 0x41C0
- Base Offset: 0x0
- Size: 0x40
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|      Name     |
|------|----------|---------------|
| 0x00 | FINGER[0]|Finger function|
| 0x08 | FINGER[1]|Finger function|
| 0x10 | FINGER[2]|Finger function|
| 0x18 | FINGER[3]|Finger function|
| 0x20 | FINGER[4]|Finger function|
| 0x28 | FINGER[5]|Finger function|
| 0x30 | FINGER[6]|Finger function|
| 0x38 | FINGER[7]|Finger function|

## FINGER register file

- Absolute Address: 0x41C0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41C0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41C4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41C8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41C8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41CC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41D0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41D0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41D4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41D8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41D8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41DC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41E0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41E0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41E4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41E8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41E8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41EC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41F0
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41F0
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41F4
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## FINGER register file

- Absolute Address: 0x41F8
- Base Offset: 0x0
- Size: 0x8
- Array Dimensions: [8]
- Array Stride: 0x8
- Total Size: 0x40

<p>A write that leaves a weight code outside finger_weight_e or more than four nonzero
weights in the finger is refused (SLVERR).</p>

|Offset|Identifier|     Name    |
|------|----------|-------------|
|  0x0 |PROFILE_LO| Taps 0 to 9 |
|  0x4 |PROFILE_HI|Taps 10 to 15|

### PROFILE_LO register

- Absolute Address: 0x41F8
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap0   |  rw  | 0x0 |  — |
| 5:3 |   tap1   |  rw  | 0x0 |  — |
| 8:6 |   tap2   |  rw  | 0x0 |  — |
| 11:9|   tap3   |  rw  | 0x0 |  — |
|14:12|   tap4   |  rw  | 0x0 |  — |
|17:15|   tap5   |  rw  | 0x0 |  — |
|20:18|   tap6   |  rw  | 0x0 |  — |
|23:21|   tap7   |  rw  | 0x0 |  — |
|26:24|   tap8   |  rw  | 0x0 |  — |
|29:27|   tap9   |  rw  | 0x0 |  — |

### PROFILE_HI register

- Absolute Address: 0x41FC
- Base Offset: 0x4
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 2:0 |   tap10  |  rw  | 0x0 |  — |
| 5:3 |   tap11  |  rw  | 0x0 |  — |
| 8:6 |   tap12  |  rw  | 0x0 |  — |
| 11:9|   tap13  |  rw  | 0x0 |  — |
|14:12|   tap14  |  rw  | 0x0 |  — |
|17:15|   tap15  |  rw  | 0x0 |  — |

## mcode address map

- Absolute Address: 0x5000
- Base Offset: 0x5000
- Size: 0x8

|Offset|Identifier|        Name       |
|------|----------|-------------------|
|  0x0 |MCODE_ADDR|Memory-code address|
|  0x4 |MCODE_DATA|  Memory-code data |

### MCODE_ADDR register

- Absolute Address: 0x5000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 6:0|   word   |  rw  | 0x0 |  — |
|12:8|   slot   |  rw  | 0x0 |  — |

#### word field

<p>word of 32 chips in the slot</p>

#### slot field

<p>slot below mcode_slots (a larger one is refused)</p>

### MCODE_DATA register

- Absolute Address: 0x5004
- Base Offset: 0x4
- Size: 0x4

<p>32 chips (bit i = chip 32 word + i, 1 = minus) into every lane's copy;
MCODE_ADDR.word then increments, wrapping within the slot.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   chips  |   w  |  —  |  — |

## perf address map

- Absolute Address: 0x6000
- Base Offset: 0x6000
- Size: 0x38

|Offset|  Identifier |        Name       |
|------|-------------|-------------------|
| 0x00 |  PERF_CTRL  |Performance control|
| 0x04 | PERF_CYCLES |         —         |
| 0x10 | LANE_BUSY[0]|         —         |
| 0x14 | LANE_BUSY[1]|         —         |
| 0x20 |LANE_SLOTS[0]|         —         |
| 0x24 |LANE_SLOTS[1]|         —         |
| 0x30 | LANE_LOAD[0]|         —         |
| 0x34 | LANE_LOAD[1]|         —         |

### PERF_CTRL register

- Absolute Address: 0x6000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |  enable  |  rw  | 0x0 |  — |
|  1 |   clear  |   w  |  —  |  — |

#### enable field

<p>counting enable</p>

#### clear field

<p>writing 1 clears every counter</p>

### PERF_CYCLES register

- Absolute Address: 0x6004
- Base Offset: 0x4
- Size: 0x4

<p>core cycles counted, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### LANE_BUSY register

- Absolute Address: 0x6010
- Base Offset: 0x10
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>cycles lane l had a channel in its arithmetic stages, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### LANE_BUSY register

- Absolute Address: 0x6014
- Base Offset: 0x10
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>cycles lane l had a channel in its arithmetic stages, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### LANE_SLOTS register

- Absolute Address: 0x6020
- Base Offset: 0x20
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>slots granted on lane l, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### LANE_SLOTS register

- Absolute Address: 0x6024
- Base Offset: 0x20
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>slots granted on lane l, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### LANE_LOAD register

- Absolute Address: 0x6030
- Base Offset: 0x30
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>cycles lane l was busy in the last completed window of 65,536 core cycles
(0 .. 65,536; load in % = value / 655.36); measured from reset, independent of
PERF_CTRL</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|16:0|   value  |   r  |  —  |  — |

### LANE_LOAD register

- Absolute Address: 0x6034
- Base Offset: 0x30
- Size: 0x4
- Array Dimensions: [2]
- Array Stride: 0x4
- Total Size: 0x8

<p>cycles lane l was busy in the last completed window of 65,536 core cycles
(0 .. 65,536; load in % = value / 655.36); measured from reset, independent of
PERF_CTRL</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|16:0|   value  |   r  |  —  |  — |

## pwr address map

- Absolute Address: 0x7000
- Base Offset: 0x7000
- Size: 0x110

<p>Q-Channel drain, clock-gate enables, gated-cycle counters.</p>

|Offset|   Identifier   |        Name       |
|------|----------------|-------------------|
| 0x000|    PWR_CTRL    |   Power control   |
| 0x004|   PWR_STATUS   |    Power status   |
| 0x008| PWR_DRAIN_LIMIT|         —         |
| 0x00C|PWR_DRAIN_CYCLES|         —         |
| 0x010|    PWR_CG_EN   | Clock-gate enables|
| 0x020|  PWR_CYCLES_LO |         —         |
| 0x024|  PWR_CYCLES_HI |         —         |
| 0x040|  PWR_GATED[0]  |Gated-cycle counter|
| 0x048|  PWR_GATED[1]  |Gated-cycle counter|
| 0x100|  PWR_QSTOP[0]  |         —         |
| 0x104|  PWR_QSTOP[1]  |         —         |
| 0x108|  PWR_QSTOP[2]  |         —         |
| 0x10C|  PWR_QSTOP[3]  |         —         |

### PWR_CTRL register

- Absolute Address: 0x7000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   clear  |   w  |  —  |  — |

#### clear field

<p>writing 1 clears every gated-cycle counter and PWR_CYCLES</p>

### PWR_STATUS register

- Absolute Address: 0x7004
- Base Offset: 0x4
- Size: 0x4

|Bits|    Identifier   |  Access |Reset|Name|
|----|-----------------|---------|-----|----|
| 2:0|      state      |    r    |  —  |  — |
|  3 |     draining    |    r    |  —  |  — |
| 5:4|   deny_reason   |    r    |  —  |  — |
|  8 |   acq_drained   |    r    |  —  |  — |
|  9 |   lanes_parked  |    r    |  —  |  — |
| 10 |  lock_loop_idle |    r    |  —  |  — |
| 11 |   dma_drained   |    r    |  —  |  — |
| 12 |dma_drain_blocked|    r    |  —  |  — |
| 13 |    snap_idle    |    r    |  —  |  — |
| 16 |     accepted    |rw, woclr| 0x0 |  — |
| 17 |      denied     |rw, woclr| 0x0 |  — |

#### state field

<p>from the QREQn level at reset: PwrRun with QREQn high, PwrStopped with it low</p>

#### accepted field

<p>a request was accepted</p>

#### denied field

<p>a request was denied</p>

### PWR_DRAIN_LIMIT register

- Absolute Address: 0x7008
- Base Offset: 0x8
- Size: 0x4

|Bits|Identifier|Access| Reset |Name|
|----|----------|------|-------|----|
|31:0|   limit  |  rw  |0x9C000|  — |

#### limit field

<p>drain bound in core cycles, taken at each request</p>

### PWR_DRAIN_CYCLES register

- Absolute Address: 0x700C
- Base Offset: 0xC
- Size: 0x4

<p>core cycles of the last drain, from its start to its accept or deny (saturating)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### PWR_CG_EN register

- Absolute Address: 0x7010
- Base Offset: 0x10
- Size: 0x4

<p>Hardware clock gating allowed; bits of absent bands or lanes read 0.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   sbuf0  |  rw  | 0x0 |  — |
|  1 |   sbuf1  |  rw  | 0x0 |  — |
|  2 |    acq   |  rw  | 0x0 |  — |
|  3 | loop_lock|  rw  | 0x0 |  — |
|  4 |    dma   |  rw  | 0x0 |  — |
|  8 |   lane0  |  rw  | 0x0 |  — |
|  9 |   lane1  |  rw  | 0x0 |  — |

### PWR_CYCLES_LO register

- Absolute Address: 0x7020
- Base Offset: 0x20
- Size: 0x4

<p>core cycles since the last clear [31:0]; the read captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### PWR_CYCLES_HI register

- Absolute Address: 0x7024
- Base Offset: 0x24
- Size: 0x4

<p>[47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  |  —  |  — |

## PWR_GATED register file

- Absolute Address: 0x7040
- Base Offset: 0x40
- Size: 0x8
- Array Dimensions: [2]
- Array Stride: 0x8
- Total Size: 0x10

|Offset|Identifier|Name|
|------|----------|----|
|  0x0 |    LO    |  — |
|  0x4 |    HI    |  — |

### LO register

- Absolute Address: 0x7040
- Base Offset: 0x0
- Size: 0x4

<p>core cycles with the lane's clock gated since the last clear [31:0]; the read
captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HI register

- Absolute Address: 0x7044
- Base Offset: 0x4
- Size: 0x4

<p>[47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  |  —  |  — |

## PWR_GATED register file

- Absolute Address: 0x7048
- Base Offset: 0x40
- Size: 0x8
- Array Dimensions: [2]
- Array Stride: 0x8
- Total Size: 0x10

|Offset|Identifier|Name|
|------|----------|----|
|  0x0 |    LO    |  — |
|  0x4 |    HI    |  — |

### LO register

- Absolute Address: 0x7048
- Base Offset: 0x0
- Size: 0x4

<p>core cycles with the lane's clock gated since the last clear [31:0]; the read
captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### HI register

- Absolute Address: 0x704C
- Base Offset: 0x4
- Size: 0x4

<p>[47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  |  —  |  — |

### PWR_QSTOP register

- Absolute Address: 0x7100
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|   chan   |rw, woclr| 0x0 |  — |

#### chan field

<p>bit j: channel 32w + j was stopped by an accepted quiesce</p>

### PWR_QSTOP register

- Absolute Address: 0x7104
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|   chan   |rw, woclr| 0x0 |  — |

#### chan field

<p>bit j: channel 32w + j was stopped by an accepted quiesce</p>

### PWR_QSTOP register

- Absolute Address: 0x7108
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|   chan   |rw, woclr| 0x0 |  — |

#### chan field

<p>bit j: channel 32w + j was stopped by an accepted quiesce</p>

### PWR_QSTOP register

- Absolute Address: 0x710C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|   chan   |rw, woclr| 0x0 |  — |

#### chan field

<p>bit j: channel 32w + j was stopped by an accepted quiesce</p>

## dma address map

- Absolute Address: 0x8000
- Base Offset: 0x8000
- Size: 0x110

<p>Ring r = 0 epoch records, 1 correlation maps, 2 snapshots (AXI ID r). Decoded by the
results DMA.</p>

|Offset|  Identifier  |  Name  |
|------|--------------|--------|
| 0x000|    RING[0]   |DMA ring|
| 0x040|    RING[1]   |DMA ring|
| 0x080|    RING[2]   |DMA ring|
| 0x100|RD_ERR_ADDR_LO|    —   |
| 0x104|RD_ERR_ADDR_HI|    —   |
| 0x108|  RD_ERR_RESP |    —   |
| 0x10C| RD_ERR_COUNT |    —   |

## RING register file

- Absolute Address: 0x8000
- Base Offset: 0x0
- Size: 0x2C
- Array Dimensions: [3]
- Array Stride: 0x40
- Total Size: 0xC0

|Offset|   Identifier   |Name|
|------|----------------|----|
| 0x00 |  RING_BASE_LO  |  — |
| 0x04 |  RING_BASE_HI  |  — |
| 0x08 |    RING_CTRL   |  — |
| 0x0C |  RING_TIMEOUT  |  — |
| 0x10 |     RING_WR    |  — |
| 0x14 |     RING_RD    |  — |
| 0x18 |   RING_STATUS  |  — |
| 0x1C |RING_ERR_ADDR_LO|  — |
| 0x20 |RING_ERR_ADDR_HI|  — |
| 0x24 |  RING_ERR_RESP |  — |
| 0x28 |  RING_DROPPED  |  — |

### RING_BASE_LO register

- Absolute Address: 0x8000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|  base_lo |  rw  | 0x0 |  — |

#### base_lo field

<p>base address [31:0]; bits [11:0] must be 0 when the ring is enabled</p>

### RING_BASE_HI register

- Absolute Address: 0x8004
- Base Offset: 0x4
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  base_hi |  rw  | 0x0 |  — |
|31:8|   zero   |  rw  | 0x0 |  — |

#### base_hi field

<p>base address [39:32]</p>

#### zero field

<p>must be 0 when the ring is enabled (the enable is refused otherwise)</p>

### RING_CTRL register

- Absolute Address: 0x8008
- Base Offset: 0x8
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |  enable  |  rw  | 0x0 |  — |
| 12:8|   size   |  rw  | 0x0 |  — |
|31:16| coalesce |  rw  | 0x0 |  — |

#### enable field

<p>enable (reads 1 while the ring runs)</p>

#### size field

<p>log2 of the slot count, 1..16 (a write while the ring runs keeps it)</p>

#### coalesce field

<p>a threshold event for every this many records exposed (0 counts as 1)</p>

### RING_TIMEOUT register

- Absolute Address: 0x800C
- Base Offset: 0xC
- Size: 0x4

<p>coalescing timeout in core cycles (0 = off)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_WR register

- Absolute Address: 0x8010
- Base Offset: 0x10
- Size: 0x4

<p>hardware write index: records written and acknowledged since the enable</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_RD register

- Absolute Address: 0x8014
- Base Offset: 0x14
- Size: 0x4

<p>host read index (0 from an accepted enable); while the ring runs a write outside
RING_WR - 2^size .. RING_WR answers SLVERR</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_STATUS register

- Absolute Address: 0x8018
- Base Offset: 0x18
- Size: 0x4

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|  0 |  running |    r    | 0x0 |  — |
|  1 | err_stop |rw, woclr| 0x0 |  — |
|  2 |  refused |rw, woclr| 0x0 |  — |
|  3 |   full   |    r    | 0x0 |  — |

#### err_stop field

<p>stopped on an AXI error</p>

#### refused field

<p>enable refused</p>

#### full field

<p>RING_WR - RING_RD = 2^size</p>

### RING_ERR_ADDR_LO register

- Absolute Address: 0x801C
- Base Offset: 0x1C
- Size: 0x4

<p>address [31:0] of the first beat of the burst that returned the error</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_ERR_ADDR_HI register

- Absolute Address: 0x8020
- Base Offset: 0x20
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  addr_hi |   r  | 0x0 |  — |

### RING_ERR_RESP register

- Absolute Address: 0x8024
- Base Offset: 0x24
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 1:0|   resp   |   r  | 0x0 |  — |
|  8 |  logged  |   r  | 0x0 |  — |

### RING_DROPPED register

- Absolute Address: 0x8028
- Base Offset: 0x28
- Size: 0x4

<p>records dropped, saturating; kept across enables, cleared by reset</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

## RING register file

- Absolute Address: 0x8040
- Base Offset: 0x0
- Size: 0x2C
- Array Dimensions: [3]
- Array Stride: 0x40
- Total Size: 0xC0

|Offset|   Identifier   |Name|
|------|----------------|----|
| 0x00 |  RING_BASE_LO  |  — |
| 0x04 |  RING_BASE_HI  |  — |
| 0x08 |    RING_CTRL   |  — |
| 0x0C |  RING_TIMEOUT  |  — |
| 0x10 |     RING_WR    |  — |
| 0x14 |     RING_RD    |  — |
| 0x18 |   RING_STATUS  |  — |
| 0x1C |RING_ERR_ADDR_LO|  — |
| 0x20 |RING_ERR_ADDR_HI|  — |
| 0x24 |  RING_ERR_RESP |  — |
| 0x28 |  RING_DROPPED  |  — |

### RING_BASE_LO register

- Absolute Address: 0x8040
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|  base_lo |  rw  | 0x0 |  — |

#### base_lo field

<p>base address [31:0]; bits [11:0] must be 0 when the ring is enabled</p>

### RING_BASE_HI register

- Absolute Address: 0x8044
- Base Offset: 0x4
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  base_hi |  rw  | 0x0 |  — |
|31:8|   zero   |  rw  | 0x0 |  — |

#### base_hi field

<p>base address [39:32]</p>

#### zero field

<p>must be 0 when the ring is enabled (the enable is refused otherwise)</p>

### RING_CTRL register

- Absolute Address: 0x8048
- Base Offset: 0x8
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |  enable  |  rw  | 0x0 |  — |
| 12:8|   size   |  rw  | 0x0 |  — |
|31:16| coalesce |  rw  | 0x0 |  — |

#### enable field

<p>enable (reads 1 while the ring runs)</p>

#### size field

<p>log2 of the slot count, 1..16 (a write while the ring runs keeps it)</p>

#### coalesce field

<p>a threshold event for every this many records exposed (0 counts as 1)</p>

### RING_TIMEOUT register

- Absolute Address: 0x804C
- Base Offset: 0xC
- Size: 0x4

<p>coalescing timeout in core cycles (0 = off)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_WR register

- Absolute Address: 0x8050
- Base Offset: 0x10
- Size: 0x4

<p>hardware write index: records written and acknowledged since the enable</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_RD register

- Absolute Address: 0x8054
- Base Offset: 0x14
- Size: 0x4

<p>host read index (0 from an accepted enable); while the ring runs a write outside
RING_WR - 2^size .. RING_WR answers SLVERR</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_STATUS register

- Absolute Address: 0x8058
- Base Offset: 0x18
- Size: 0x4

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|  0 |  running |    r    | 0x0 |  — |
|  1 | err_stop |rw, woclr| 0x0 |  — |
|  2 |  refused |rw, woclr| 0x0 |  — |
|  3 |   full   |    r    | 0x0 |  — |

#### err_stop field

<p>stopped on an AXI error</p>

#### refused field

<p>enable refused</p>

#### full field

<p>RING_WR - RING_RD = 2^size</p>

### RING_ERR_ADDR_LO register

- Absolute Address: 0x805C
- Base Offset: 0x1C
- Size: 0x4

<p>address [31:0] of the first beat of the burst that returned the error</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_ERR_ADDR_HI register

- Absolute Address: 0x8060
- Base Offset: 0x20
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  addr_hi |   r  | 0x0 |  — |

### RING_ERR_RESP register

- Absolute Address: 0x8064
- Base Offset: 0x24
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 1:0|   resp   |   r  | 0x0 |  — |
|  8 |  logged  |   r  | 0x0 |  — |

### RING_DROPPED register

- Absolute Address: 0x8068
- Base Offset: 0x28
- Size: 0x4

<p>records dropped, saturating; kept across enables, cleared by reset</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

## RING register file

- Absolute Address: 0x8080
- Base Offset: 0x0
- Size: 0x2C
- Array Dimensions: [3]
- Array Stride: 0x40
- Total Size: 0xC0

|Offset|   Identifier   |Name|
|------|----------------|----|
| 0x00 |  RING_BASE_LO  |  — |
| 0x04 |  RING_BASE_HI  |  — |
| 0x08 |    RING_CTRL   |  — |
| 0x0C |  RING_TIMEOUT  |  — |
| 0x10 |     RING_WR    |  — |
| 0x14 |     RING_RD    |  — |
| 0x18 |   RING_STATUS  |  — |
| 0x1C |RING_ERR_ADDR_LO|  — |
| 0x20 |RING_ERR_ADDR_HI|  — |
| 0x24 |  RING_ERR_RESP |  — |
| 0x28 |  RING_DROPPED  |  — |

### RING_BASE_LO register

- Absolute Address: 0x8080
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|  base_lo |  rw  | 0x0 |  — |

#### base_lo field

<p>base address [31:0]; bits [11:0] must be 0 when the ring is enabled</p>

### RING_BASE_HI register

- Absolute Address: 0x8084
- Base Offset: 0x4
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  base_hi |  rw  | 0x0 |  — |
|31:8|   zero   |  rw  | 0x0 |  — |

#### base_hi field

<p>base address [39:32]</p>

#### zero field

<p>must be 0 when the ring is enabled (the enable is refused otherwise)</p>

### RING_CTRL register

- Absolute Address: 0x8088
- Base Offset: 0x8
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |  enable  |  rw  | 0x0 |  — |
| 12:8|   size   |  rw  | 0x0 |  — |
|31:16| coalesce |  rw  | 0x0 |  — |

#### enable field

<p>enable (reads 1 while the ring runs)</p>

#### size field

<p>log2 of the slot count, 1..16 (a write while the ring runs keeps it)</p>

#### coalesce field

<p>a threshold event for every this many records exposed (0 counts as 1)</p>

### RING_TIMEOUT register

- Absolute Address: 0x808C
- Base Offset: 0xC
- Size: 0x4

<p>coalescing timeout in core cycles (0 = off)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_WR register

- Absolute Address: 0x8090
- Base Offset: 0x10
- Size: 0x4

<p>hardware write index: records written and acknowledged since the enable</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_RD register

- Absolute Address: 0x8094
- Base Offset: 0x14
- Size: 0x4

<p>host read index (0 from an accepted enable); while the ring runs a write outside
RING_WR - 2^size .. RING_WR answers SLVERR</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### RING_STATUS register

- Absolute Address: 0x8098
- Base Offset: 0x18
- Size: 0x4

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|  0 |  running |    r    | 0x0 |  — |
|  1 | err_stop |rw, woclr| 0x0 |  — |
|  2 |  refused |rw, woclr| 0x0 |  — |
|  3 |   full   |    r    | 0x0 |  — |

#### err_stop field

<p>stopped on an AXI error</p>

#### refused field

<p>enable refused</p>

#### full field

<p>RING_WR - RING_RD = 2^size</p>

### RING_ERR_ADDR_LO register

- Absolute Address: 0x809C
- Base Offset: 0x1C
- Size: 0x4

<p>address [31:0] of the first beat of the burst that returned the error</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RING_ERR_ADDR_HI register

- Absolute Address: 0x80A0
- Base Offset: 0x20
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  addr_hi |   r  | 0x0 |  — |

### RING_ERR_RESP register

- Absolute Address: 0x80A4
- Base Offset: 0x24
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 1:0|   resp   |   r  | 0x0 |  — |
|  8 |  logged  |   r  | 0x0 |  — |

### RING_DROPPED register

- Absolute Address: 0x80A8
- Base Offset: 0x28
- Size: 0x4

<p>records dropped, saturating; kept across enables, cleared by reset</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RD_ERR_ADDR_LO register

- Absolute Address: 0x8100
- Base Offset: 0x100
- Size: 0x4

<p>address [31:0] of the first beat of the logged read burst</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### RD_ERR_ADDR_HI register

- Absolute Address: 0x8104
- Base Offset: 0x104
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  addr_hi |   r  | 0x0 |  — |

### RD_ERR_RESP register

- Absolute Address: 0x8108
- Base Offset: 0x108
- Size: 0x4

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
| 1:0|   resp   |    r    | 0x0 |  — |
|  8 |  logged  |rw, woclr| 0x0 |  — |

#### logged field

<p>a failing read burst was logged; the first one while 0 is logged</p>

### RD_ERR_COUNT register

- Absolute Address: 0x810C
- Base Offset: 0x10C
- Size: 0x4

<p>failing read bursts since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

## loop address map

- Absolute Address: 0xA000
- Base Offset: 0xA000
- Size: 0x300

<p>Per-channel loop parameters through staging registers and LOOP_CMD; a staging write
while LOOP_CMD_STATUS.busy is set answers SLVERR. Coefficient sets are written
directly.</p>

|Offset|   Identifier  |      Name     |
|------|---------------|---------------|
| 0x000|    LOOP_CMD   |  Loop command |
| 0x004|LOOP_CMD_STATUS|       —       |
| 0x010|    STG_CTRL   |       —       |
| 0x014|    STG_SETS   |       —       |
| 0x01C|   STG_RATIO   |       —       |
| 0x020|  STG_CARR_AID |       —       |
| 0x024|  STG_CODE_AID |       —       |
| 0x028|  STG_CARR_OVR |       —       |
| 0x02C|  STG_CODE_OVR |       —       |
| 0x030|  STG_AT_EPOCH |       —       |
| 0x040|   LOOP_RB[0]  |       —       |
| 0x044|   LOOP_RB[1]  |       —       |
| 0x048|   LOOP_RB[2]  |       —       |
| 0x04C|   LOOP_RB[3]  |       —       |
| 0x050|   LOOP_RB[4]  |       —       |
| 0x054|   LOOP_RB[5]  |       —       |
| 0x058|   LOOP_RB[6]  |       —       |
| 0x05C|   LOOP_RB[7]  |       —       |
| 0x060|   LOOP_RB[8]  |       —       |
| 0x064|   LOOP_RB[9]  |       —       |
| 0x068|  LOOP_RB[10]  |       —       |
| 0x06C|  LOOP_RB[11]  |       —       |
| 0x070|  LOOP_RB[12]  |       —       |
| 0x074|  LOOP_RB[13]  |       —       |
| 0x078|  LOOP_RB[14]  |       —       |
| 0x07C|  LOOP_RB[15]  |       —       |
| 0x080|  LOOP_EPOCHS  |       —       |
| 0x084|  LOOP_UPDATES |       —       |
| 0x088| LOOP_SWITCHES |       —       |
| 0x100|     SET[0]    |Coefficient set|
| 0x140|     SET[1]    |Coefficient set|
| 0x180|     SET[2]    |Coefficient set|
| 0x1C0|     SET[3]    |Coefficient set|
| 0x200|     SET[4]    |Coefficient set|
| 0x240|     SET[5]    |Coefficient set|
| 0x280|     SET[6]    |Coefficient set|
| 0x2C0|     SET[7]    |Coefficient set|

### LOOP_CMD register

- Absolute Address: 0xA000
- Base Offset: 0x0
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 7:0 |  channel |   w  |  —  |  — |
| 11:8|    op    |   w  |  —  |  — |
|  16 | grp_ctrl |   w  |  —  |  — |
|  17 | grp_prof |   w  |  —  |  — |
|  18 |  grp_aid |   w  |  —  |  — |
|  19 |  grp_ovr |   w  |  —  |  — |
|21:20|  timing  |   w  |  —  |  — |

#### grp_ctrl field

<p>WRITE: the control group (STG_CTRL)</p>

#### grp_prof field

<p>WRITE: the profile group (STG_SETS, STG_RATIO)</p>

#### grp_aid field

<p>WRITE: the aiding group (STG_CARR_AID, STG_CODE_AID)</p>

#### grp_ovr field

<p>WRITE: the override group (STG_CARR_OVR, STG_CODE_OVR)</p>

### LOOP_CMD_STATUS register

- Absolute Address: 0xA004
- Base Offset: 0x4
- Size: 0x4

<p>Status of the last command: busy from an accepted command until it has taken
effect; refused or done for the last command.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   busy   |   r  | 0x0 |  — |
|  1 |  refused |   r  | 0x0 |  — |
|  2 |   done   |   r  | 0x0 |  — |

### STG_CTRL register

- Absolute Address: 0xA010
- Base Offset: 0x10
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |  enable  |  rw  | 0x0 |  — |
|  1  | override |  rw  | 0x0 |  — |
|  2  |   pilot  |  rw  | 0x0 |  — |
|  3  |   band   |  rw  | 0x0 |  — |
| 6:4 |    fe    |  rw  | 0x0 |  — |
| 10:8|    fp    |  rw  | 0x1 |  — |
|14:12|    fl    |  rw  | 0x2 |  — |
|  16 | lock_sel |  rw  | 0x0 |  — |

#### pilot field

<p>1: four-quadrant PLL and FLL; 0: Costas</p>

#### fe field

<p>early finger</p>

#### fp field

<p>prompt finger</p>

#### fl field

<p>late finger</p>

#### lock_sel field

<p>0: the profile follows the pessimistic phase lock; 1: the optimistic one</p>

### STG_SETS register

- Absolute Address: 0xA014
- Base Offset: 0x14
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 2:0| set_pull |  rw  | 0x0 |  — |
| 6:4| set_track|  rw  | 0x0 |  — |
|10:8| set_long |  rw  | 0x0 |  — |

### STG_RATIO register

- Absolute Address: 0xA01C
- Base Offset: 0x1C
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|19:0|   ratio  |  rw  | 0x0 |  — |

#### ratio field

<p>carrier-to-code aiding ratio R, signed, units of 2^-24</p>

### STG_CARR_AID register

- Absolute Address: 0xA020
- Base Offset: 0x20
- Size: 0x4

<p>host carrier aiding word HC, signed</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CODE_AID register

- Absolute Address: 0xA024
- Base Offset: 0x24
- Size: 0x4

<p>host code aiding word HK, signed</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CARR_OVR register

- Absolute Address: 0xA028
- Base Offset: 0x28
- Size: 0x4

<p>host override carrier word OC</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_CODE_OVR register

- Absolute Address: 0xA02C
- Base Offset: 0x2C
- Size: 0x4

<p>host override code word OK</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### STG_AT_EPOCH register

- Absolute Address: 0xA030
- Base Offset: 0x30
- Size: 0x4

<p>epoch index E of a WRITE with timing 2</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA040
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA044
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA048
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA04C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA050
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA054
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA058
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA05C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA060
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA064
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA068
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA06C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA070
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA074
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA078
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_RB register

- Absolute Address: 0xA07C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [16]
- Array Stride: 0x4
- Total Size: 0x40

<p>after READ: RB0 [0] valid, [1] rv, [3:2] q, [4] up, [5] full, [6]
prev_sym_end, [8] pending, [10:9] pending timing, [31:16] thr; RB1 BC; RB2
BK; RB3 p; RB4/RB5 w; RB6/RB7 a; RB8/RB9 yp; RB10/RB11 C; RB12 uc; RB13 uk;
RB14/RB15 s</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_EPOCHS register

- Absolute Address: 0xA080
- Base Offset: 0x80
- Size: 0x4

<p>epochs processed since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_UPDATES register

- Absolute Address: 0xA084
- Base Offset: 0x84
- Size: 0x4

<p>loop updates written since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOOP_SWITCHES register

- Absolute Address: 0xA088
- Base Offset: 0x88
- Size: 0x4

<p>pending parameter sets applied since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

## SET register file

- Absolute Address: 0xA100
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA100
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA104
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA108
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA10C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA110
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA114
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA118
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA11C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA120
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA124
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA128
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA140
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA140
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA144
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA148
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA14C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA150
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA154
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA158
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA15C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA160
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA164
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA168
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA180
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA180
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA184
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA188
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA18C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA190
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA194
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA198
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA19C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1A0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1A4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA1A8
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA1C0
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA1C0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1C4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1C8
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1CC
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1D0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1D4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1D8
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1DC
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1E0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA1E4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA1E8
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA200
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA200
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA204
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA208
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA20C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA210
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA214
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA218
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA21C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA220
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA224
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA228
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA240
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA240
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA244
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA248
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA24C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA250
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA254
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA258
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA25C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA260
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA264
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA268
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA280
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA280
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA284
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA288
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA28C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA290
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA294
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA298
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA29C
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2A0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2A4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA2A8
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## SET register file

- Absolute Address: 0xA2C0
- Base Offset: 0x100
- Size: 0x2C
- Array Dimensions: [8]
- Array Stride: 0x40
- Total Size: 0x200

|Offset|Identifier|Name|
|------|----------|----|
| 0x00 |  COEF[0] |  — |
| 0x04 |  COEF[1] |  — |
| 0x08 |  COEF[2] |  — |
| 0x0C |  COEF[3] |  — |
| 0x10 |  COEF[4] |  — |
| 0x14 |  COEF[5] |  — |
| 0x18 |  COEF[6] |  — |
| 0x1C |  COEF[7] |  — |
| 0x20 |  COEF[8] |  — |
| 0x24 |  COEF[9] |  — |
| 0x28 | SET_MODE |  — |

### COEF register

- Absolute Address: 0xA2C0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2C4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2C8
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2CC
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2D0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2D4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2D8
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2DC
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2E0
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### COEF register

- Absolute Address: 0xA2E4
- Base Offset: 0x0
- Size: 0x4
- Array Dimensions: [10]
- Array Stride: 0x4
- Total Size: 0x28

<p>coefficient k: K1, K2, K3, F2, F3, G, W, Q, D6, D7</p>

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|   mant   |  rw  | 0x0 |  — |
|21:16|   shift  |  rw  | 0x0 |  — |

#### mant field

<p>mantissa M (the coefficient is M x 2^-S)</p>

#### shift field

<p>shift S</p>

### SET_MODE register

- Absolute Address: 0xA2E8
- Base Offset: 0x28
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 | fll_wide |  rw  | 0x0 |  — |
|  1 |  coh_sym |  rw  | 0x0 |  — |

#### fll_wide field

<p>four-quadrant FLL with the consecutive-quarter rule</p>

#### coh_sym field

<p>coherent integration over the lock unit's symbols</p>

## lock address map

- Absolute Address: 0xB000
- Base Offset: 0xB000
- Size: 0x290

<p>Per-channel parameters through staging registers and LOCK_CMD; a staging write while
LOCK_CMD_STATUS.busy is set answers SLVERR. The global parameters take effect in the
cycle after the write.</p>

|Offset|   Identifier  |    Name    |
|------|---------------|------------|
| 0x000|    LOCK_CMD   |Lock command|
| 0x004|LOCK_CMD_STATUS|      —     |
| 0x010|    STG_CTRL   |      —     |
| 0x014|    STG_SYM    |      —     |
| 0x018|    STG_CN0    |      —     |
| 0x01C|    STG_CORR   |      —     |
| 0x040|   LOCK_RB[0]  |      —     |
| 0x044|   LOCK_RB[1]  |      —     |
| 0x048|   LOCK_RB[2]  |      —     |
| 0x04C|   LOCK_RB[3]  |      —     |
| 0x080|    LOCK_K1    |      —     |
| 0x084|    LOCK_K2    |      —     |
| 0x088|    LOCK_CNT   |      —     |
| 0x08C|    CN0_CFG    |      —     |
| 0x090|     CL_THR    |      —     |
| 0x094|   BSYNC_CFG   |      —     |
| 0x098|   FLOCK_CFG   |      —     |
| 0x09C| LOCK_IRQ_MASK |      —     |
| 0x0A0|  LOCK_EPOCHS  |      —     |
| 0x100|  LOCK_STAT[0] |      —     |
| 0x104|  LOCK_STAT[1] |      —     |
| 0x108|  LOCK_STAT[2] |      —     |
| 0x10C|  LOCK_STAT[3] |      —     |
| 0x110|  LOCK_STAT[4] |      —     |
| 0x114|  LOCK_STAT[5] |      —     |
| 0x118|  LOCK_STAT[6] |      —     |
| 0x11C|  LOCK_STAT[7] |      —     |
| 0x120|  LOCK_STAT[8] |      —     |
| 0x124|  LOCK_STAT[9] |      —     |
| 0x128| LOCK_STAT[10] |      —     |
| 0x12C| LOCK_STAT[11] |      —     |
| 0x130| LOCK_STAT[12] |      —     |
| 0x134| LOCK_STAT[13] |      —     |
| 0x138| LOCK_STAT[14] |      —     |
| 0x13C| LOCK_STAT[15] |      —     |
| 0x140| LOCK_STAT[16] |      —     |
| 0x144| LOCK_STAT[17] |      —     |
| 0x148| LOCK_STAT[18] |      —     |
| 0x14C| LOCK_STAT[19] |      —     |
| 0x150| LOCK_STAT[20] |      —     |
| 0x154| LOCK_STAT[21] |      —     |
| 0x158| LOCK_STAT[22] |      —     |
| 0x15C| LOCK_STAT[23] |      —     |
| 0x160| LOCK_STAT[24] |      —     |
| 0x164| LOCK_STAT[25] |      —     |
| 0x168| LOCK_STAT[26] |      —     |
| 0x16C| LOCK_STAT[27] |      —     |
| 0x170| LOCK_STAT[28] |      —     |
| 0x174| LOCK_STAT[29] |      —     |
| 0x178| LOCK_STAT[30] |      —     |
| 0x17C| LOCK_STAT[31] |      —     |
| 0x200|  LOCK_CHG[0]  |      —     |
| 0x204|  LOCK_CHG[1]  |      —     |
| 0x208|  LOCK_CHG[2]  |      —     |
| 0x20C|  LOCK_CHG[3]  |      —     |
| 0x280|  LOCK_IEN[0]  |      —     |
| 0x284|  LOCK_IEN[1]  |      —     |
| 0x288|  LOCK_IEN[2]  |      —     |
| 0x28C|  LOCK_IEN[3]  |      —     |

### LOCK_CMD register

- Absolute Address: 0xB000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  channel |   w  |  —  |  — |
|11:8|    op    |   w  |  —  |  — |

### LOCK_CMD_STATUS register

- Absolute Address: 0xB004
- Base Offset: 0x4
- Size: 0x4

<p>Status of the last command: busy from an accepted command until it has taken
effect; refused or done for the last command.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   busy   |   r  | 0x0 |  — |
|  1 |  refused |   r  | 0x0 |  — |
|  2 |   done   |   r  | 0x0 |  — |

### STG_CTRL register

- Absolute Address: 0xB010
- Base Offset: 0x10
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
|  0  |  enable  |  rw  | 0x0 |  — |
|  1  |   fl_en  |  rw  | 0x0 |  — |
|  2  |  fl_auto |  rw  | 0x0 |  — |
| 5:4 |   mode   |  rw  | 0x0 |  — |
| 10:8|    fp    |  rw  | 0x1 |  — |
|20:16|    ps    |  rw  | 0x0 |  — |

#### fl_en field

<p>false-frequency-lock detection</p>

#### fl_auto field

<p>apply the false-lock correction</p>

#### fp field

<p>prompt finger</p>

### STG_SYM register

- Absolute Address: 0xB014
- Base Offset: 0x14
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 4:0 |    win   |  rw  | 0x14|  — |
| 12:8|  sym_len |  rw  | 0x14|  — |
|20:16|  sym_ofs |  rw  | 0x0 |  — |

#### win field

<p>C/N0 window M, 2..20</p>

#### sym_len field

<p>symbol length L in epochs, 1..20</p>

#### sym_ofs field

<p>symbol offset, below sym_len</p>

### STG_CN0 register

- Absolute Address: 0xB018
- Base Offset: 0x18
- Size: 0x4

|Bits|Identifier|Access| Reset|Name|
|----|----------|------|------|----|
|15:0|  cn0_ofs |  rw  |0x1E00|  — |

### STG_CORR register

- Absolute Address: 0xB01C
- Base Offset: 0x1C
- Size: 0x4

<p>corr (signed)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### LOCK_RB register

- Absolute Address: 0xB040
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>after READ: RB0 [7:0] status, [31:16] cn0; RB1 F; RB2 [15:0] pc, [31:16] oc;
RB3 [4:0] next bin index, [12:8] edge, [20:16] cand, [31:24] stab</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOCK_RB register

- Absolute Address: 0xB044
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>after READ: RB0 [7:0] status, [31:16] cn0; RB1 F; RB2 [15:0] pc, [31:16] oc;
RB3 [4:0] next bin index, [12:8] edge, [20:16] cand, [31:24] stab</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOCK_RB register

- Absolute Address: 0xB048
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>after READ: RB0 [7:0] status, [31:16] cn0; RB1 F; RB2 [15:0] pc, [31:16] oc;
RB3 [4:0] next bin index, [12:8] edge, [20:16] cand, [31:24] stab</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOCK_RB register

- Absolute Address: 0xB04C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>after READ: RB0 [7:0] status, [31:16] cn0; RB1 F; RB2 [15:0] pc, [31:16] oc;
RB3 [4:0] next bin index, [12:8] edge, [20:16] cand, [31:24] stab</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOCK_K1 register

- Absolute Address: 0xB080
- Base Offset: 0x80
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|    k1    |  rw  |0x653|  — |

#### k1 field

<p>k1 x 2^16 (0.0247)</p>

### LOCK_K2 register

- Absolute Address: 0xB084
- Base Offset: 0x84
- Size: 0x4

|Bits|Identifier|Access| Reset|Name|
|----|----------|------|------|----|
|15:0|    k2    |  rw  |0xAA7F|  — |

#### k2 field

<p>k2 x 2^16 (0.666)</p>

### LOCK_CNT register

- Absolute Address: 0xB088
- Base Offset: 0x88
- Size: 0x4

| Bits|Identifier|Access|Reset|Name|
|-----|----------|------|-----|----|
| 15:0|    lp    |  rw  | 0x32|  — |
|31:16|    lo    |  rw  | 0xF0|  — |

#### lp field

<p>pessimistic lock count LP</p>

#### lo field

<p>optimistic lock count LO</p>

### CN0_CFG register

- Absolute Address: 0xB08C
- Base Offset: 0x8C
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 2:0|     a    |  rw  | 0x3 |  — |
|15:8|  cn0_min |  rw  | 0x4 |  — |

#### a field

<p>C/N0 smoothing shift</p>

### CL_THR register

- Absolute Address: 0xB090
- Base Offset: 0x90
- Size: 0x4

|Bits|Identifier|Access| Reset|Name|
|----|----------|------|------|----|
|15:0|    thr   |  rw  |0x1900|  — |

#### thr field

<p>code-lock threshold, dB-Hz x 2^8</p>

### BSYNC_CFG register

- Absolute Address: 0xB094
- Base Offset: 0x94
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 3:0|    bs    |  rw  | 0x6 |  — |
| 7:4|    cm    |  rw  | 0x5 |  — |
|15:8|   nconf  |  rw  | 0x32|  — |

### FLOCK_CFG register

- Absolute Address: 0xB098
- Base Offset: 0x98
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|    nfl   |  rw  | 0x32|  — |
|11:8|    fs    |  rw  | 0x4 |  — |

### LOCK_IRQ_MASK register

- Absolute Address: 0xB09C
- Base Offset: 0x9C
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 5:0|   mask   |  rw  | 0x37|  — |

#### mask field

<p>status bits whose change sets LOCK_CHG</p>

### LOCK_EPOCHS register

- Absolute Address: 0xB0A0
- Base Offset: 0xA0
- Size: 0x4

<p>epochs taken since reset, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB100
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB104
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB108
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB10C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB110
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB114
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB118
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB11C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB120
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB124
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB128
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB12C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB130
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB134
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB138
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB13C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB140
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB144
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB148
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB14C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB150
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB154
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB158
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB15C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB160
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB164
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB168
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB16C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB170
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB174
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB178
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_STAT register

- Absolute Address: 0xB17C
- Base Offset: 0x100
- Size: 0x4
- Array Dimensions: [32]
- Array Stride: 0x4
- Total Size: 0x80

<p>Status bytes (lock_status_t) of channels 4w .. 4w+3, channel 4w in [7:0].</p>

|Bits|  Identifier  |Access|Reset|Name|
|----|--------------|------|-----|----|
|  0 | ch0_opt_lock |   r  | 0x0 |  — |
|  1 | ch0_pess_lock|   r  | 0x0 |  — |
|  2 | ch0_code_lock|   r  | 0x0 |  — |
|  3 | ch0_cn0_valid|   r  | 0x0 |  — |
|  4 | ch0_bit_sync |   r  | 0x0 |  — |
|  5 |ch0_false_lock|   r  | 0x0 |  — |
|  8 | ch1_opt_lock |   r  | 0x0 |  — |
|  9 | ch1_pess_lock|   r  | 0x0 |  — |
| 10 | ch1_code_lock|   r  | 0x0 |  — |
| 11 | ch1_cn0_valid|   r  | 0x0 |  — |
| 12 | ch1_bit_sync |   r  | 0x0 |  — |
| 13 |ch1_false_lock|   r  | 0x0 |  — |
| 16 | ch2_opt_lock |   r  | 0x0 |  — |
| 17 | ch2_pess_lock|   r  | 0x0 |  — |
| 18 | ch2_code_lock|   r  | 0x0 |  — |
| 19 | ch2_cn0_valid|   r  | 0x0 |  — |
| 20 | ch2_bit_sync |   r  | 0x0 |  — |
| 21 |ch2_false_lock|   r  | 0x0 |  — |
| 24 | ch3_opt_lock |   r  | 0x0 |  — |
| 25 | ch3_pess_lock|   r  | 0x0 |  — |
| 26 | ch3_code_lock|   r  | 0x0 |  — |
| 27 | ch3_cn0_valid|   r  | 0x0 |  — |
| 28 | ch3_bit_sync |   r  | 0x0 |  — |
| 29 |ch3_false_lock|   r  | 0x0 |  — |

### LOCK_CHG register

- Absolute Address: 0xB200
- Base Offset: 0x200
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|    chg   |rw, woclr| 0x0 |  — |

#### chg field

<p>bit i: the status of channel 32w + i changed (bits of channels beyond NC read
0)</p>

### LOCK_CHG register

- Absolute Address: 0xB204
- Base Offset: 0x200
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|    chg   |rw, woclr| 0x0 |  — |

#### chg field

<p>bit i: the status of channel 32w + i changed (bits of channels beyond NC read
0)</p>

### LOCK_CHG register

- Absolute Address: 0xB208
- Base Offset: 0x200
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|    chg   |rw, woclr| 0x0 |  — |

#### chg field

<p>bit i: the status of channel 32w + i changed (bits of channels beyond NC read
0)</p>

### LOCK_CHG register

- Absolute Address: 0xB20C
- Base Offset: 0x200
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|31:0|    chg   |rw, woclr| 0x0 |  — |

#### chg field

<p>bit i: the status of channel 32w + i changed (bits of channels beyond NC read
0)</p>

### LOCK_IEN register

- Absolute Address: 0xB280
- Base Offset: 0x280
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|    ien   |  rw  | 0x0 |  — |

#### ien field

<p>bit i: a change of channel 32w + i raises the lock-change event (bits of
channels beyond NC read 0 and are ignored on write)</p>

### LOCK_IEN register

- Absolute Address: 0xB284
- Base Offset: 0x280
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|    ien   |  rw  | 0x0 |  — |

#### ien field

<p>bit i: a change of channel 32w + i raises the lock-change event (bits of
channels beyond NC read 0 and are ignored on write)</p>

### LOCK_IEN register

- Absolute Address: 0xB288
- Base Offset: 0x280
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|    ien   |  rw  | 0x0 |  — |

#### ien field

<p>bit i: a change of channel 32w + i raises the lock-change event (bits of
channels beyond NC read 0 and are ignored on write)</p>

### LOCK_IEN register

- Absolute Address: 0xB28C
- Base Offset: 0x280
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|    ien   |  rw  | 0x0 |  — |

#### ien field

<p>bit i: a change of channel 32w + i raises the lock-change event (bits of
channels beyond NC read 0 and are ignored on write)</p>

## acq address map

- Absolute Address: 0xC000
- Base Offset: 0xC000
- Size: 0x104

<p>Job queue (a descriptor ring in system memory), handover pool and templates,
counters.</p>

|Offset|   Identifier   |       Name      |
|------|----------------|-----------------|
| 0x000|    ACQ_CTRL    |        —        |
| 0x004|   ACQ_STATUS   |        —        |
| 0x008|   ACQ_BASE_LO  |        —        |
| 0x00C|   ACQ_BASE_HI  |        —        |
| 0x010|    ACQ_SIZE    |        —        |
| 0x014|    ACQ_HEAD    |        —        |
| 0x018|    ACQ_TAIL    |        —        |
| 0x01C| ACQ_ERR_ADDR_LO|        —        |
| 0x020| ACQ_ERR_ADDR_HI|        —        |
| 0x024|  ACQ_ERR_RESP  |        —        |
| 0x028|  ACQ_JOBS_DONE |        —        |
| 0x02C|ACQ_JOBS_REFUSED|        —        |
| 0x030|   ACQ_CYC_JOB  |        —        |
| 0x034|   ACQ_CYC_MAC  |        —        |
| 0x038|    ACQ_LAST    |        —        |
| 0x03C| ACQ_HO_LATENCY |        —        |
| 0x040| ACQ_HO_POOL[0] |        —        |
| 0x044| ACQ_HO_POOL[1] |        —        |
| 0x048| ACQ_HO_POOL[2] |        —        |
| 0x04C| ACQ_HO_POOL[3] |        —        |
| 0x080| ACQ_TEMPLATE[0]|Handover template|
| 0x0A0| ACQ_TEMPLATE[1]|Handover template|
| 0x0C0| ACQ_TEMPLATE[2]|Handover template|
| 0x0E0| ACQ_TEMPLATE[3]|Handover template|
| 0x100|     ACQ_CFG    |        —        |

### ACQ_CTRL register

- Absolute Address: 0xC000
- Base Offset: 0x0
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |  enable  |  rw  | 0x0 |  — |

#### enable field

<p>writing 1 while disabled checks ACQ_BASE and ACQ_SIZE and starts the queue</p>

### ACQ_STATUS register

- Absolute Address: 0xC004
- Base Offset: 0x4
- Size: 0x4

|Bits|Identifier|  Access |Reset|Name|
|----|----------|---------|-----|----|
|  0 |  running |    r    | 0x0 |  — |
|  1 |read_error|rw, woclr| 0x0 |  — |
|  2 |  refused |rw, woclr| 0x0 |  — |
|  3 |   idle   |    r    | 0x1 |  — |

#### read_error field

<p>stopped on a read error</p>

#### refused field

<p>enable refused</p>

#### idle field

<p>no descriptor queued, no job prepared or running, no record waiting</p>

### ACQ_BASE_LO register

- Absolute Address: 0xC008
- Base Offset: 0x8
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|  base_lo |  rw  | 0x0 |  — |

#### base_lo field

<p>descriptor ring base [31:0] ([11:0] must be 0)</p>

### ACQ_BASE_HI register

- Absolute Address: 0xC00C
- Base Offset: 0xC
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  base_hi |  rw  | 0x0 |  — |
|31:8|   zero   |  rw  | 0x0 |  — |

#### base_hi field

<p>descriptor ring base [39:32]</p>

#### zero field

<p>must be 0 when the queue is enabled (the base is then at or above 2^40: the
enable is refused)</p>

### ACQ_SIZE register

- Absolute Address: 0xC010
- Base Offset: 0x10
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 3:0|   size   |  rw  | 0x0 |  — |

#### size field

<p>log2 of the descriptor slots, 1..12</p>

### ACQ_HEAD register

- Absolute Address: 0xC014
- Base Offset: 0x14
- Size: 0x4

<p>host write index: descriptors TAIL .. HEAD - 1 are ready (0 from an accepted
enable)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### ACQ_TAIL register

- Absolute Address: 0xC018
- Base Offset: 0x18
- Size: 0x4

<p>descriptors fetched</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_ERR_ADDR_LO register

- Absolute Address: 0xC01C
- Base Offset: 0x1C
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_ERR_ADDR_HI register

- Absolute Address: 0xC020
- Base Offset: 0x20
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 7:0|  addr_hi |   r  | 0x0 |  — |

### ACQ_ERR_RESP register

- Absolute Address: 0xC024
- Base Offset: 0x24
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
| 1:0|   resp   |   r  | 0x0 |  — |
|  8 |   valid  |   r  | 0x0 |  — |

### ACQ_JOBS_DONE register

- Absolute Address: 0xC028
- Base Offset: 0x28
- Size: 0x4

<p>job-done records sent, wrapping</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_JOBS_REFUSED register

- Absolute Address: 0xC02C
- Base Offset: 0x2C
- Size: 0x4

<p>descriptors refused by the checks, wrapping</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_CYC_JOB register

- Absolute Address: 0xC030
- Base Offset: 0x30
- Size: 0x4

<p>job cycles of all jobs since the enable, wrapping</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_CYC_MAC register

- Absolute Address: 0xC034
- Base Offset: 0x34
- Size: 0x4

<p>correlator running cycles of all jobs since the enable, wrapping</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_LAST register

- Absolute Address: 0xC038
- Base Offset: 0x38
- Size: 0x4

| Bits|Identifier|Access| Reset|Name|
|-----|----------|------|------|----|
| 7:0 |    tag   |   r  |  0x0 |  — |
| 15:8|  status  |   r  |  0x0 |  — |
|31:16|  channel |   r  |0xFFFF|  — |

#### channel field

<p>handover channel (0xFFFF none)</p>

### ACQ_HO_LATENCY register

- Absolute Address: 0xC03C
- Base Offset: 0x3C
- Size: 0x4

<p>core cycles from the last confirmation to the first slot grant of its
channel, saturating</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### ACQ_HO_POOL register

- Absolute Address: 0xC040
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   pool   |  rw  | 0x0 |  — |

#### pool field

<p>bit k: channel 32w + k may be allocated by the handover (bits of channels
beyond num_channels read 0 and are ignored on write)</p>

### ACQ_HO_POOL register

- Absolute Address: 0xC044
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   pool   |  rw  | 0x0 |  — |

#### pool field

<p>bit k: channel 32w + k may be allocated by the handover (bits of channels
beyond num_channels read 0 and are ignored on write)</p>

### ACQ_HO_POOL register

- Absolute Address: 0xC048
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   pool   |  rw  | 0x0 |  — |

#### pool field

<p>bit k: channel 32w + k may be allocated by the handover (bits of channels
beyond num_channels read 0 and are ignored on write)</p>

### ACQ_HO_POOL register

- Absolute Address: 0xC04C
- Base Offset: 0x40
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   pool   |  rw  | 0x0 |  — |

#### pool field

<p>bit k: channel 32w + k may be allocated by the handover (bits of channels
beyond num_channels read 0 and are ignored on write)</p>

## ACQ_TEMPLATE register file

- Absolute Address: 0xC080
- Base Offset: 0x80
- Size: 0x14
- Array Dimensions: [4]
- Array Stride: 0x20
- Total Size: 0x80

|Offset| Identifier|Name|
|------|-----------|----|
| 0x00 |     T0    |  — |
| 0x04 |SEC_CODE[0]|  — |
| 0x08 |SEC_CODE[1]|  — |
| 0x0C |SEC_CODE[2]|  — |
| 0x10 |SEC_CODE[3]|  — |

### T0 register

- Absolute Address: 0xC080
- Base Offset: 0x0
- Size: 0x4

| Bits|  Identifier |Access|Reset|Name|
|-----|-------------|------|-----|----|
| 7:0 |epoch_periods|  rw  | 0x0 |  — |
|  8  | loop_closed |  rw  | 0x0 |  — |
| 11:9|   profile   |  rw  | 0x0 |  — |
|13:12| tap_spacing |  rw  | 0x0 |  — |
|21:14|   sec_len   |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC084
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC088
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC08C
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC090
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

## ACQ_TEMPLATE register file

- Absolute Address: 0xC0A0
- Base Offset: 0x80
- Size: 0x14
- Array Dimensions: [4]
- Array Stride: 0x20
- Total Size: 0x80

|Offset| Identifier|Name|
|------|-----------|----|
| 0x00 |     T0    |  — |
| 0x04 |SEC_CODE[0]|  — |
| 0x08 |SEC_CODE[1]|  — |
| 0x0C |SEC_CODE[2]|  — |
| 0x10 |SEC_CODE[3]|  — |

### T0 register

- Absolute Address: 0xC0A0
- Base Offset: 0x0
- Size: 0x4

| Bits|  Identifier |Access|Reset|Name|
|-----|-------------|------|-----|----|
| 7:0 |epoch_periods|  rw  | 0x0 |  — |
|  8  | loop_closed |  rw  | 0x0 |  — |
| 11:9|   profile   |  rw  | 0x0 |  — |
|13:12| tap_spacing |  rw  | 0x0 |  — |
|21:14|   sec_len   |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0A4
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0A8
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0AC
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0B0
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

## ACQ_TEMPLATE register file

- Absolute Address: 0xC0C0
- Base Offset: 0x80
- Size: 0x14
- Array Dimensions: [4]
- Array Stride: 0x20
- Total Size: 0x80

|Offset| Identifier|Name|
|------|-----------|----|
| 0x00 |     T0    |  — |
| 0x04 |SEC_CODE[0]|  — |
| 0x08 |SEC_CODE[1]|  — |
| 0x0C |SEC_CODE[2]|  — |
| 0x10 |SEC_CODE[3]|  — |

### T0 register

- Absolute Address: 0xC0C0
- Base Offset: 0x0
- Size: 0x4

| Bits|  Identifier |Access|Reset|Name|
|-----|-------------|------|-----|----|
| 7:0 |epoch_periods|  rw  | 0x0 |  — |
|  8  | loop_closed |  rw  | 0x0 |  — |
| 11:9|   profile   |  rw  | 0x0 |  — |
|13:12| tap_spacing |  rw  | 0x0 |  — |
|21:14|   sec_len   |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0C4
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0C8
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0CC
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0D0
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

## ACQ_TEMPLATE register file

- Absolute Address: 0xC0E0
- Base Offset: 0x80
- Size: 0x14
- Array Dimensions: [4]
- Array Stride: 0x20
- Total Size: 0x80

|Offset| Identifier|Name|
|------|-----------|----|
| 0x00 |     T0    |  — |
| 0x04 |SEC_CODE[0]|  — |
| 0x08 |SEC_CODE[1]|  — |
| 0x0C |SEC_CODE[2]|  — |
| 0x10 |SEC_CODE[3]|  — |

### T0 register

- Absolute Address: 0xC0E0
- Base Offset: 0x0
- Size: 0x4

| Bits|  Identifier |Access|Reset|Name|
|-----|-------------|------|-----|----|
| 7:0 |epoch_periods|  rw  | 0x0 |  — |
|  8  | loop_closed |  rw  | 0x0 |  — |
| 11:9|   profile   |  rw  | 0x0 |  — |
|13:12| tap_spacing |  rw  | 0x0 |  — |
|21:14|   sec_len   |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0E4
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0E8
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0EC
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SEC_CODE register

- Absolute Address: 0xC0F0
- Base Offset: 0x4
- Size: 0x4
- Array Dimensions: [4]
- Array Stride: 0x4
- Total Size: 0x10

<p>T1..T4: sec_code[31:0] .. sec_code[127:96]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### ACQ_CFG register

- Absolute Address: 0xC100
- Base Offset: 0x100
- Size: 0x4

| Bits| Identifier |Access|Reset|Name|
|-----|------------|------|-----|----|
| 7:0 | gc_sections|   r  | 0x10|  — |
| 15:8|gc_taps_log2|   r  | 0x7 |  — |
|23:16|doppler_bins|   r  | 0x8 |  — |
|31:24|gc_codes_max|   r  | 0x4 |  — |

## snap address map

- Absolute Address: 0xD000
- Base Offset: 0xD000
- Size: 0x30

<p>Snapshot window, start and status; records on the snapshot ring.</p>

|Offset|  Identifier  |      Name      |
|------|--------------|----------------|
| 0x00 |   SNAP_CMD   |Snapshot command|
| 0x04 |  SNAP_STATUS | Snapshot status|
| 0x08 |   SNAP_CFG   |        —       |
| 0x0C |   SNAP_LEN   |        —       |
| 0x10 | SNAP_START_LO|        —       |
| 0x14 | SNAP_START_HI|        —       |
| 0x18 |  SNAP_OFFSET |        —       |
| 0x20 | SNAP_FIRST_LO|        —       |
| 0x24 | SNAP_FIRST_HI|        —       |
| 0x28 |SNAP_DELIVERED|        —       |
| 0x2C |   SNAP_INFO  |        —       |

### SNAP_CMD register

- Absolute Address: 0xD000
- Base Offset: 0x0
- Size: 0x4

<p>Both bits set: SLVERR, no effect.</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |    arm   |   w  |  —  |  — |
|  1 |   abort  |   w  |  —  |  — |

#### arm field

<p>start a snapshot with SNAP_CFG, SNAP_LEN, SNAP_START and SNAP_OFFSET (SLVERR
while busy)</p>

#### abort field

<p>end the running snapshot (no effect while idle)</p>

### SNAP_STATUS register

- Absolute Address: 0xD004
- Base Offset: 0x4
- Size: 0x4

| Bits| Identifier |  Access |Reset|Name|
|-----|------------|---------|-----|----|
|  0  |    busy    |    r    | 0x0 |  — |
|  1  |   waiting  |    r    | 0x0 |  — |
|  2  |    done    |rw, woclr| 0x0 |  — |
|  3  |    lost    |rw, woclr| 0x0 |  — |
|  4  |   refused  |rw, woclr| 0x0 |  — |
|  5  |band_stopped|rw, woclr| 0x0 |  — |
|  6  |   aborted  |rw, woclr| 0x0 |  — |
| 11:8|   status   |    r    | 0x0 |  — |
|23:16|     seq    |    r    | 0x0 |  — |

#### lost field

<p>ended with SnapOverrun</p>

#### refused field

<p>ended with a refusal (status 4 to 7)</p>

#### status field

<p>status of the last snapshot that ended</p>

#### seq field

<p>sequence number of the last ARM</p>

### SNAP_CFG register

- Absolute Address: 0xD008
- Base Offset: 0x8
- Size: 0x4

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|  0 |   band   |  rw  | 0x0 |  — |
|  4 |   mode   |  rw  | 0x0 |  — |

### SNAP_LEN register

- Absolute Address: 0xD00C
- Base Offset: 0xC
- Size: 0x4

<p>samples, a multiple of 8 from 8 (checked at the ARM)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SNAP_START_LO register

- Absolute Address: 0xD010
- Base Offset: 0x10
- Size: 0x4

<p>absolute start sample index [31:0]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SNAP_START_HI register

- Absolute Address: 0xD014
- Base Offset: 0x14
- Size: 0x4

<p>absolute start sample index [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |  rw  | 0x0 |  — |

### SNAP_OFFSET register

- Absolute Address: 0xD018
- Base Offset: 0x18
- Size: 0x4

<p>signed sample offset added to the strobe's sample index</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |  rw  | 0x0 |  — |

### SNAP_FIRST_LO register

- Absolute Address: 0xD020
- Base Offset: 0x20
- Size: 0x4

<p>first sample index of the running or last snapshot once resolved [31:0]; the read
captures [47:32]</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  |  —  |  — |

### SNAP_FIRST_HI register

- Absolute Address: 0xD024
- Base Offset: 0x24
- Size: 0x4

<p>[47:32] held by the last LO read</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|15:0|   value  |   r  |  —  |  — |

### SNAP_DELIVERED register

- Absolute Address: 0xD028
- Base Offset: 0x28
- Size: 0x4

<p>samples of the running or last snapshot written into records (cleared at the ARM)</p>

|Bits|Identifier|Access|Reset|Name|
|----|----------|------|-----|----|
|31:0|   value  |   r  | 0x0 |  — |

### SNAP_INFO register

- Absolute Address: 0xD02C
- Base Offset: 0x2C
- Size: 0x4

| Bits|  Identifier  |Access|Reset|Name|
|-----|--------------|------|-----|----|
| 15:0|record_samples|   r  |0x7F0|  — |
|23:16| beat_samples |   r  | 0x8 |  — |
|27:24|   comp_bits  |   r  | 0x5 |  — |

#### record_samples field

<p>samples per full record</p>

#### beat_samples field

<p>samples per data beat</p>

#### comp_bits field

<p>stored bits per component</p>

## Field encodings

### acq_status_e

Fields: acq.ACQ_LAST.status

|Value|Name|Meaning|
|-----|----|-------|
|0|AcqDone|no detection|
|1|AcqDetected|a detection in a job without handover|
|2|AcqHandedOver|confirmed and handed over|
|3|AcqNotConfirmed|the confirmation dwell did not confirm|
|4|AcqNoChannel|no free channel in the handover pool|
|5|AcqNoBoundary|no code-period start for the handover|
|6|AcqOverrun|a dwell's samples were overwritten|
|7|AcqBandStopped|the band stopped during a dwell|
|8|AcqStartInvalid|the start index is not in the buffer|
|9|AcqReadError|a descriptor or memory-code read returned an error|
|10|AcqHoCfgError|the scheduler put the handed-over channel in ChanCfgError|
|16|AcqBadRate|descriptor refused: rate 3|
|17|AcqBadMode|descriptor refused: groups or bypass with handover|
|18|AcqBadBand|descriptor refused: band beyond num_bands|
|19|AcqBadCount|descriptor refused: ncoh or ncnc 0|
|20|AcqBadRange|descriptor refused: phase_count 0 or above H|
|21|AcqBadCode|descriptor refused: a code description|

### axi_resp_e

Fields: dma.RING[0].RING_ERR_RESP.resp, dma.RD_ERR_RESP.resp, acq.ACQ_ERR_RESP.resp

|Value|Name|Meaning|
|-----|----|-------|
|0|RespOkay|OKAY (no error logged)|
|1|RespExokay|EXOKAY (never logged)|
|2|RespSlverr|SLVERR|
|3|RespDecerr|DECERR|

### chan_cmd_op_e

Fields: chan.CHAN_CMD.op

|Value|Name|Meaning|
|-----|----|-------|
|0|ChanCmdNone|refused (unknown operation)|
|1|ChanCmdStart|configuration, start values and staging shadow into the channel, then run|
|2|ChanCmdStop|the channel stops at its current slot end and becomes idle|
|3|ChanCmdShadow|staging shadow into the host shadow, pending for the next boundary|
|4|ChanCmdRead|status and context snapshot into READBACK|
|5|ChanCmdHandover|the acquisition unit's START; refused from the host as unknown|

### chan_state_e

Fields: chan.READBACK0.state, chan.CHAN_STATE[0].ch0, chan.CHAN_STATE[0].ch1, chan.CHAN_STATE[0].ch2, chan.CHAN_STATE[0].ch3, chan.CHAN_STATE[0].ch4, chan.CHAN_STATE[0].ch5, chan.CHAN_STATE[0].ch6, chan.CHAN_STATE[0].ch7

|Value|Name|Meaning|
|-----|----|-------|
|0|ChanIdle|stopped, configuration writable|
|1|ChanStarting|enabled, waiting for its first slot|
|2|ChanRunning|running|
|3|ChanOverrun|stopped: the writer lapped the channel's read pointer|
|4|ChanCfgError|refused at start: illegal configuration|
|5|ChanQuiesced|stopped by a quiesce (power control park stop)|

### code_src_e

Fields: chan.STG_CFG3.code_src

|Value|Name|Meaning|
|-----|----|-------|
|0|CodeSrcLfsr|dual-LFSR Gold generator|
|1|CodeSrcMemory|memory-code slot|

### decim_e

Fields: fe.PORT[0].FE_CFG.decim

|Value|Name|Meaning|
|-----|----|-------|
|0|Decim1|filter bypassed|
|1|Decim2|decimation by 2|
|2|Decim4|decimation by 4 (81.84 to 20.46 Msps)|
|3|Decim5|decimation by 5|
|4|Decim10|decimation by 10 (81.84 to 8.184 Msps)|
|5|Decim20|decimation by 20 (81.84 to 4.092 Msps)|
|6|Decim40|decimation by 40 (81.84 to 2.046 Msps); code 7 is refused|

### finger_weight_e

Fields: profile.PROFILE[0].FINGER[0].PROFILE_LO.tap0, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap1, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap2, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap3, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap4, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap5, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap6, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap7, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap8, profile.PROFILE[0].FINGER[0].PROFILE_LO.tap9, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap10, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap11, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap12, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap13, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap14, profile.PROFILE[0].FINGER[0].PROFILE_HI.tap15

|Value|Name|Meaning|
|-----|----|-------|
|0|WeightZero|weight 0|
|1|WeightPlus1|weight +1|
|2|WeightPlus2|weight +2|
|6|WeightMinus2|weight -2|
|7|WeightMinus1|weight -1 (codes 3, 4 and 5 are refused)|

### lock_cmd_op_e

Fields: lock.LOCK_CMD.op

|Value|Name|Meaning|
|-----|----|-------|
|0|LockCmdNone|refused (unknown operation)|
|1|LockCmdWrite|staging into the channel's parameters; state marked for restart|
|2|LockCmdRead|parameters into the staging registers, state into LOCK_RB|
|3|LockCmdReset|mark the channel's state for restart|

### lock_mode_e

Fields: lock.STG_CTRL.mode

|Value|Name|Meaning|
|-----|----|-------|
|0|LockModeNone|no symbols|
|1|LockModeSearch|energy-search bit synchronization (GPS L1 C/A)|
|2|LockModeCode|boundary from the code structure (sym_ofs at epoch 0)|
|3|LockModeBad|refused by WRITE|

### loop_cmd_op_e

Fields: loop.LOOP_CMD.op

|Value|Name|Meaning|
|-----|----|-------|
|0|LoopCmdNone|refused (unknown operation)|
|1|LoopCmdWrite|the selected staging groups into the channel's parameters|
|2|LoopCmdRead|active parameters into the staging registers, state into LOOP_RB|
|3|LoopCmdReset|clear the state's valid flag (next epoch initializes)|
|4|LoopCmdReadPending|the pending groups into their staging registers|

### loop_timing_e

Fields: loop.LOOP_CMD.timing

|Value|Name|Meaning|
|-----|----|-------|
|0|LoopTimingNow|into the active set at once|
|1|LoopTimingCommit|pending until the channel's next host commit|
|2|LoopTimingEpoch|pending until the boundary of epoch STG_AT_EPOCH|
|3|LoopTimingBad|refused|

### pwr_deny_e

Fields: pwr.PWR_STATUS.deny_reason

|Value|Name|Meaning|
|-----|----|-------|
|0|PwrDenyNone|no deny (0 after an accept)|
|1|PwrDenyRingError|a ring stopped on an error|
|2|PwrDenyRingFull|a running ring with no free slot while a record is offered at its input|
|3|PwrDenyLimit|the drain limit was reached|

### pwr_state_e

Fields: pwr.PWR_STATUS.state

|Value|Name|Meaning|
|-----|----|-------|
|0|PwrRun|running|
|1|PwrDrain|draining: no new work, open work completing|
|2|PwrFlush|flushing the DMA|
|3|PwrStop|stopping the lanes|
|4|PwrStopped|quiesced (Q_STOPPED), or out of a reset with QREQn low|
|5|PwrDenied|the last request was denied|

### rf_fmt_e

Fields: fe.PORT[0].FE_CFG.fmt

|Value|Name|Meaning|
|-----|----|-------|
|0|RfFmt2Bit|2-bit sign/magnitude samples|
|1|RfFmt4Bit|4-bit sign/magnitude samples|

### snap_mode_e

Fields: snap.SNAP_CFG.mode

|Value|Name|Meaning|
|-----|----|-------|
|0|SnapModeAbsolute|the first sample is SNAP_START|
|1|SnapModeStrobe|the time-capture strobe of the band's port plus SNAP_OFFSET|

### snap_status_e

Fields: snap.SNAP_STATUS.status

|Value|Name|Meaning|
|-----|----|-------|
|0|SnapOk|every sample of the window delivered|
|1|SnapOverrun|samples overwritten before they were read|
|2|SnapBandStopped|the band stopped during the snapshot|
|3|SnapAborted|ended by ABORT|
|4|SnapRefusedOld|refused: the start is no longer in the buffer|
|5|SnapRefusedBefore|refused: the start is before the stream's first sample|
|6|SnapRefusedBand|refused: the band is not running|
|7|SnapRefusedLen|refused: the length is 0 or not a multiple of 8|

### tap_spacing_e

Fields: chan.STG_SHADOW2.tap_spacing, acq.ACQ_TEMPLATE[0].T0.tap_spacing

|Value|Name|Meaning|
|-----|----|-------|
|0|TapSpacing1|delay-line taps 1 sample apart|
|1|TapSpacing2|delay-line taps 2 samples apart|
|2|TapSpacing3|delay-line taps 3 samples apart|
|3|TapSpacing4|delay-line taps 4 samples apart|
