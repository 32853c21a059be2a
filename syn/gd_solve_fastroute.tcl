# global routing of gd_solve: the platform's layer settings, with more of M8 held back
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25

# The router left minimum-step violations where an M8 wire over the lanes jogged across the
# tracks at a via, because global routing had filled the M8 tracks there. Half of M8 is kept
# free of global routes, so the detailed router has room to stay on its tracks.
set_global_routing_layer_adjustment M8 0.5

set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
