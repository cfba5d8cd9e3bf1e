"""The results DMA's outputs checked against the clock of the domain that samples them: what
core-clock units take (record readies, read-client response, register answer, events, idle and
drain status) may change only at a core-clock edge or with the core reset, the AXI4 manager
outputs only at a bus-clock edge or with the bus reset (integration guide, "Resets": no output
of a domain changes between its clock edges). Zero-delay simulation shows a flop cleared by the
other domain's reset as a change at that reset's instant, between the consumer's edges."""

from sim.sync_output_checker import SyncOutputChecker


def start_dma_sync_checkers(u_dma, clk_core, clk_bus) -> list:
    """u_dma: the acg_dma instance; clk_core, clk_bus: the consumers' clocks."""
    u = u_dma
    core_outputs = [u.epoch_ready_o, u.map_ready_o, u.snap_ready_o, u.rd_req_ready_o,
                    u.rd_rsp_valid_o, (u.rd_rsp_o, u.rd_rsp_valid_o), u.reg_rsp_valid_o,
                    (u.reg_rsp_o, u.reg_rsp_valid_o), u.evt_ring_o, u.evt_error_o, u.idle_o,
                    u.drained_o, u.drain_blocked_o, u.evt_pending_o]
    return [SyncOutputChecker(clk_core, core_outputs, [u.rst_core_ni], "DMA core side").start(),
            SyncOutputChecker(clk_bus, [u.axi_req_o], [u.rst_bus_ni], "DMA bus side").start()]
