# The floorplan stores the platform's layer adjustment, so a unit that needs another one sets it
# again right before its global route
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  $::env(ABD_LAYER_ADJUSTMENT)
