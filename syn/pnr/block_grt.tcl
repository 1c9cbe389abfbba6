# Global routing over hardened blocks

# Give the global router every M6 and M7 track. Over the blocks these are the
# only horizontal and vertical layers, and with the platform's 25% reserve
# about 50 places there stay one track short.
set_global_routing_layer_adjustment M6-M7 0
