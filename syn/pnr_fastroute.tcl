# Global routing layers of the accumulate datapath, set again before global routing

# The platform keeps 25% of every layer back in global routing. The
# datapath's second run ended global routing with 4 overflows (2 on M2, 2 on
# M4) among 30.8% usage, so its run keeps 20% back.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.20
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
