// Synthesis top of the results DMA (acg_dma): one instance with the interface types of acg_syn_pkg
// and its ports left open. syn/acg_unit.tcl makes the instance's module the design top under this
// module's name, so the netlist's ports are those of acg_dma.
module acg_syn_dma;

  import acg_syn_pkg::*;

  acg_dma #(
    .Cfg           (Cfg),
    .epoch_rec_in_t(epoch_rec_in_t),
    .rec_beat_t    (rec_beat_t),
    .dma_rd_req_t  (dma_rd_req_t),
    .dma_rd_rsp_t  (dma_rd_rsp_t),
    .reg_req_t     (acg_pkg::reg_req_t),
    .reg_rsp_t     (acg_pkg::reg_rsp_t),
    .axi_req_t     (axi_req_t),
    .axi_rsp_t     (axi_rsp_t)
  ) u_unit ();

endmodule
