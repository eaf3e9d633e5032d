# The stash entries leave the unit at its ports, so ports spread over the die
# edge drew the stash registers apart and the lookup key reached their compare
# late. The lookup and stash ports share the middle of the bottom edge, above
# which the macro grid leaves a band for the stash and the hash.
set_io_pin_constraint -region bottom:250-970 -pin_names [get_ports {kb_em_key* seq_em_* bundle_em_* \
  em_seq_* em_upd_stash* upd_em_stash_write*}]
