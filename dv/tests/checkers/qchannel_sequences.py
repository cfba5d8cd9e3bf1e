"""Q-Channel sequences for the checker tests: legal handshakes and one violation of each rule.

A sequence is a list of (QREQn, QACCEPTn, QDENY, QACTIVE, cycles) steps; every step holds its
levels for the given number of clock cycles. Each violation is named after the checker
assertion that must catch it.
"""

RUN = (1, 1, 0)
REQUEST = (0, 1, 0)
STOPPED = (0, 0, 0)
EXIT = (1, 0, 0)
DENIED = (0, 1, 1)
CONTINUE = (1, 1, 1)


def _steps(*states, hold=3, active=1):
    return [(*s, active, hold) for s in states]


# Legal: accept and exit, deny and continue, a second accept, QACTIVE toggling.
LEGAL = (
    _steps(RUN, REQUEST, STOPPED, EXIT, RUN)
    + _steps(REQUEST, DENIED, CONTINUE, RUN, active=0)
    + _steps(REQUEST, STOPPED, STOPPED, EXIT, RUN)
)

# One illegal transition each, after a legal prefix; key = assertion expected to fire.
VIOLATIONS = {
    # QACCEPTn low with QDENY high (device).
    "qchan_accept_deny_exclusive": _steps(RUN, REQUEST, STOPPED) + _steps((0, 0, 1)),
    # QREQn falls from Q_CONTINUE, before the device released QDENY.
    "qchan_req_from_run": _steps(RUN, REQUEST, DENIED, CONTINUE, (0, 1, 1)),
    # QREQn withdrawn in Q_REQUEST, before any answer.
    "qchan_req_held_until_answer": _steps(RUN, REQUEST, RUN),
    # QACCEPTn falls while QREQn is high.
    "qchan_accept_only_on_request": _steps(RUN, (1, 0, 0)),
    # QACCEPTn rises while QREQn is still low.
    "qchan_accept_release_on_exit": _steps(RUN, REQUEST, STOPPED, REQUEST),
    # QDENY rises while QREQn is high.
    "qchan_deny_only_on_request": _steps(RUN, (1, 1, 1)),
    # QDENY falls while QREQn is still low.
    "qchan_deny_release_on_continue": _steps(RUN, REQUEST, DENIED, REQUEST),
    # Out of reset in Q_EXIT (QREQn high, QACCEPTn low): QACCEPTn not at the level of QREQn.
    "qchan_reset_state": _steps(EXIT, RUN),
}

# Levels (QREQn, QACCEPTn, QDENY, QACTIVE) during reset: Q_RUN unless the violation is the state
# out of reset.
RESET_LEVELS = {"qchan_reset_state": (*EXIT, 0)}
DEFAULT_RESET_LEVELS = (*RUN, 0)
