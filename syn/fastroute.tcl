# The global router leaves Metal4 and Metal5 almost empty at the platform's 5 % adjustment,
# and the detailed router then spends hours on shorts in the Metal2 pin access. Metal2 and
# Metal3 are derated so the global routes climb to the upper layers.
set_global_routing_layer_adjustment Metal2 0.45
set_global_routing_layer_adjustment Metal3 0.25
set_global_routing_layer_adjustment Metal4-Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
