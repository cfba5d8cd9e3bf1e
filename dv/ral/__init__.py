"""Register abstraction of the testbench: the map generated from rtl/regs/acg_regs.rdl
(acg_regs_map.py, `make regs`) and its reading (rdl_map.py)."""
