// Request, configuration and result types of the default build for the ev_fix proof

`include "ev_typedef.svh"

package ev_fix_formal_pkg;
  `EV_TYPEDEF_ALL(ev_pkg::EvCfgDefault)
endpackage
