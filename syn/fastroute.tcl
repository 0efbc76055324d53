# Global routing keeps a fifth of each layer free, so detailed routing has room around the dense Metal2 pin access
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.20

# Units whose first detailed-routing iteration met 46,000 to 112,000 violations, nearly all Metal2 spacing faults and
# shorts, with Metal2 and Metal3 carrying 30% to 55% of their tracks in global routing against 3% to 24% on Metal4
# and Metal5. Holding back more of the two lower layers moves demand up: in a read of kal_enc's global route, 0.50
# and 0.40 took 24% of the Metal2 demand to Metal4 and Metal5 with no overflow.
set lower_layer_adjustment {
  kal_list {Metal2 0.50 Metal3 0.40}
  kal_tree {Metal2 0.50 Metal3 0.40}
  kal_rrec {Metal2 0.50 Metal3 0.40}
  kal_enc  {Metal2 0.50 Metal3 0.40}
  kal_sort {Metal2 0.50 Metal3 0.40}
}
if {[dict exists $lower_layer_adjustment $::env(DESIGN_NAME)]} {
  dict for {layer adjustment} [dict get $lower_layer_adjustment $::env(DESIGN_NAME)] {
    set_global_routing_layer_adjustment $layer $adjustment
  }
}

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
