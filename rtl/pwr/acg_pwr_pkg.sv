// Power control definitions: device states, deny reasons, clock-gate unit indices.
//
// Function: the states of the Q-Channel device and its drain (doc/units/pwr.rst), the deny
// reasons of PWR_STATUS and the unit index of each clock gate, which is its PWR_CG_EN bit.
// Latency: none (definitions only). Handshakes: none.
package acg_pwr_pkg;

  // Device states. PWR_STATUS.state shows PwrStopChan and PwrStopBand both as 3.
  typedef enum logic [2:0] {
    PwrRun      = 3'd0,  // Q_RUN; Q_REQUEST until the synchronized request is seen
    PwrDrain    = 3'd1,  // Q_REQUEST: new work refused, running work completes
    PwrFlush    = 3'd2,  // Q_REQUEST: the DMA flushes and receives every response
    PwrStopChan = 3'd3,  // Q_REQUEST: the parked channels are stopped
    PwrStopped  = 3'd4,  // Q_STOPPED; Q_EXIT until the withdrawal is seen
    PwrDenied   = 3'd5,  // Q_DENIED; Q_CONTINUE until the withdrawal is seen
    PwrStopBand = 3'd6   // Q_REQUEST: the running bands are stopped
  } pwr_state_e;

  // Reasons of a deny (PWR_STATUS.deny_reason).
  typedef enum logic [1:0] {
    DenyNone      = 2'd0,  // no deny since the last accept
    DenyRingError = 2'd1,  // a DMA ring is stopped on an error
    DenyRingFull  = 2'd2,  // a running ring has no free slot while a record is offered
    DenyLimit     = 2'd3   // the drain did not complete within PWR_DRAIN_LIMIT
  } deny_reason_e;

  // Clock-gate units (the bit of PWR_CG_EN): bands 0 and 1, acquisition, loop engine with the
  // lock unit, DMA core side, then lane l at CgLane0 + l.
  localparam int unsigned CgBand0 = 0;
  localparam int unsigned CgAcq = 2;
  localparam int unsigned CgLoop = 3;
  localparam int unsigned CgDma = 4;
  localparam int unsigned CgLane0 = 8;

  // Cycles a unit's clock stays on after its last activity (pipeline tails).
  localparam int unsigned CgHoldCycles = 32;

endpackage
