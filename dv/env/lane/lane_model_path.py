"""Puts dv/model on sys.path so that `import acg_model` finds the reference model."""

import sys
from pathlib import Path

_MODEL = str(Path(__file__).resolve().parents[1] / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)
