"""pytest setup for the C driver's host-side tests: dv/ (the fw package) and dv/model (the
reference model) on the import path, and the driver's shared library built by `make sw` into
this session's temporary folder."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[2]
for path in (DV, DV / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


@pytest.fixture(scope="session")
def lib(tmp_path_factory):
    from fw import acg_lib
    path = acg_lib.build(tmp_path_factory.mktemp("sw") / "libacg_drv.so")
    return acg_lib.load(path)
