// Synthesis top of the front-end conditioner (acg_frontend): one instance with the interface types
// of acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design
// top under this module's name, so the netlist's ports are those of acg_frontend.
module acg_syn_frontend;

  import acg_syn_pkg::*;

  acg_frontend #(
    .Cfg        (Cfg),
    .sbuf_word_t(sbuf_word_t),
    .fe_word_t  (fe_word_t)
  ) u_unit ();

endmodule
