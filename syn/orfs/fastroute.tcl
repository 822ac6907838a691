# =============================================================================
# fastroute.tcl : global routing layers and their capacity
# =============================================================================

# Cell pins are reached from M2 and M3, so the global router is kept to part of
# their tracks and sends longer wires up. With the platform's uniform 25% the
# router filled M2 and M3 and left M4 to M7 almost empty, and detailed routing
# spent its iterations on the pin-access violations of the dense rows.
set_global_routing_layer_adjustment M2 0.6
set_global_routing_layer_adjustment M3 0.6
set_global_routing_layer_adjustment M4-$::env(MAX_ROUTING_LAYER) 0.25

set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
