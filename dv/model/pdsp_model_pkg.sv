package pdsp_model_pkg;
  import pdsp_pkg::*;

  `include "model_math.svh"
  `include "model_cfg.svh"
  `include "foe_model.svh"
  `include "cpe_model.svh"
  `include "unwrap_model.svh"
  `include "frame_model.svh"
  `include "egress_model.svh"
  `include "chain_model.svh"

endpackage
