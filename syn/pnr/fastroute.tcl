# Global routing layers

# Reserve more of Metal2 and Metal3 for pin access and local wiring, so that
# the global route puts the longer nets on Metal4 and Metal5 and leaves Metal2
# free for the detailed router.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
