# Frequency fill global route layers

# Take the platform's layers and adjustments, then take 60% of the Metal2
# capacity away from global route, against 5% on the other layers. The fill's
# nets are short, so global route kept nearly all of them on Metal2 and
# Metal3, with 0.5% of Metal4's capacity in use, and detailed route then ran
# out of Metal2 beside the pins, where every pin lands its Metal1 via.
source $::env(PLATFORM_DIR)/fastroute.tcl
set_global_routing_layer_adjustment Metal2 0.60
