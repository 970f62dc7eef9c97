// Fails elaboration when a build row of the Makefile differs from its named configuration.
module build_check #(
    parameter srg_pkg::srg_cfg_t CFG   = '0,
    parameter srg_pkg::srg_cfg_t NAMED = '0
) ();

  if (CFG != NAMED) begin : g_mismatch
    $error("build configuration differs from srg_pkg");
  end

endmodule
