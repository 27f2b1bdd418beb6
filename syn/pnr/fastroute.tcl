# Global routing layers

# Reserve more of Metal2 and Metal3 for pin access and local wiring, so that
# the global route puts the longer nets on Metal4 and Metal5. With the
# platform's 5% on every layer the detailed router started from about 86,000
# Metal2 shorts and spacing violations while Metal4 and Metal5 carried 8% of
# the wire.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
