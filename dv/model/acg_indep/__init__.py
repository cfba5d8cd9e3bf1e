"""Independent floating-point references, written apart from the bit-exact model: this package
imports nothing from acg_model and shares none of its code, so that an agreement between the
two is evidence and not a shared mistake.

Modules: acq_float (FFT acquisition search with exact complex exponentials and exact magnitude,
and its own GPS L1 C/A code generator); lock_float (phase lock indicators, narrowband-wideband
C/N0, energy-search bit synchronization, symbols and the residual frequency, in floating point);
corr_float (a tracked signal's accumulators from its phase, frequency and code errors);
loop_float (the FLL-assisted PLL and carrier-aided DLL in estimator-predictor form);
preint_float (a tracked signal's prompt power mixed per sample and once per pre-integration
window, and the window loss of the theory).
"""

from .acq_float import (FloatSearchResult, gps_ca_code, hypothesis_distance,  # noqa: F401
                        replica, search)
