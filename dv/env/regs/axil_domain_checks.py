"""The register interface's outputs checked against the clock of the domain that samples them:
the access it offers to the register file (core clock, or with the core reset) and the
AXI4-Lite response channels and readies (bus clock, or with the bus reset). Integration guide,
"Resets": no output of a domain changes between its clock edges. The readies follow the
manager's VALIDs combinationally (AXI4-Lite subordinate, unit page), which the manager model
drives at bus edges."""

from sim.sync_output_checker import SyncOutputChecker


def start_axil_sync_checkers(u_axil_sub, clk_core, clk_bus) -> list:
    """u_axil_sub: the acg_axil_sub instance; clk_core, clk_bus: the consumers' clocks."""
    u = u_axil_sub
    return [SyncOutputChecker(clk_core, [u.reg_req_valid_o, (u.reg_req_o, u.reg_req_valid_o)],
                              [u.rst_core_ni], "register interface core side").start(),
            SyncOutputChecker(clk_bus, [u.axil_rsp_o], [u.rst_bus_ni],
                              "register interface bus side").start()]
