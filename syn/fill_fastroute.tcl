# Frequency fill global route layers

# Take 60% of the Metal2 capacity away from global route, against 5% on the
# other layers as in the platform's script. The fill's nets are short, so
# global route kept nearly all of them on Metal2 and Metal3, with 0.5% of
# Metal4's capacity in use, and detailed route then ran out of Metal2 beside
# the pins, where every pin lands its Metal1 via.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.05
set_global_routing_layer_adjustment Metal2 0.60

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
