# Interface pins kept together, set before the pins are placed

# The pin placer puts each pin near its own cells, so a wide interface can end up spread over
# several edges. In the full build the decoder port's tdata pins went to three edges and
# dec_tready_i to one of them, which left its skid slice registers between pins hundreds of um
# apart, and the same happened to the AXI4-Lite read data. Each such interface is therefore placed
# as one group, with its handshake pins beside its data.

foreach pattern {dec_* s_axil_*} {
  set_io_pin_constraint -group -pin_names $pattern
  puts "Pin group $pattern: [llength [get_ports $pattern]] pins"
}
