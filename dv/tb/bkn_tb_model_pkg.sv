// Reference model imports

package bkn_tb_model_pkg;

  `include "bkn_model_dpi.svh"

endpackage
