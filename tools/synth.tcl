# Full-size synthesis at the slow corner
# Words: output folder, then optional NAME=VALUE parameters of aq_qcu

set out [lindex $argv 0]
set params [lrange $argv 1 end]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 8}]

# Slow-corner cells first (the first library sets the units), macros last
foreach lib {
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  fakeram7_256x32.lib
  fakeram7_256x256.lib
  fakeram_256x64.lib
  fakeregfile_128x64.lib
} {
  read_liberty $platform/$lib
}

# Sources from the design's file list
set files {}
set list [open rtl/aq_syn.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} continue
  lappend files $line
}
close $list

set param_args {}
foreach p $params {
  lappend param_args -parameter $p
}
read_rtl -top aq_qcu -include rtl/include {*}$param_args {*}$files

set_design_rules -same_polarity
set_register_copies -max_fanout 24
read_sdc syn/constraints.sdc

# Aim at 90% of the period, so the estimate leaves room for the router's wires
set_layout_estimate -figures {aim 0.9}
synthesize -effort 2

# Layout estimate: paths timed with the buffers that placement will add
report_estimate -path_count 1

# Netlist as built, before any buffering
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_checks -path_count 10 -group_path_count 10 -format end
report_checks -path_count 1
report_cell_usage
report_design_area

# Paths that only the full size has: fan-out from the register block to the qubits, the
# feedback table to every lane, and the group controller across every lane
foreach {label from to} {
  "register writes to the qubit registers" {u_regs.u_axi.*} {u_regs.g_qubit*}
  "qubit registers to the register read word" {u_regs.g_qubit*} {u_regs.select_word_q*}
  "register block to the qubit datapaths" {u_regs.*} {u_ddc_bank.* u_integrator.* u_discriminator.*}
  "register block to the lanes and engines" {u_regs.*} {g_qubit*}
  "feedback results to the table and engines" {u_feedback.stage_*} {u_feedback.entry* g_qubit*}
  "feedback table to the capture answers" {u_feedback.entry*} {u_feedback.capture_rsp*}
  "lane capture requests to the answers" {g_qubit*} {u_feedback.capture_rsp*}
  "lanes and engines to the group controller" {g_qubit*} {u_group_ctrl.*}
  "group controller to the lanes and engines" {u_group_ctrl.*} {g_qubit*}
  "group controller within itself" {u_group_ctrl.*} {u_group_ctrl.*}
} {
  puts "Full-size path: $label"
  report_checks -from $from -to $to -path_count 1 -format end
}

# Paths inside the datapath units that hold copied registers or split adds, the reset engine's
# in-flight list and the decoder port
foreach {label from to} {
  "NCO phase accumulators" {u_ddc_bank.*u_nco.theta_* u_ddc_bank.*u_nco.ahead_q* u_ddc_bank.*u_nco.carry_q*}
    {u_ddc_bank.*u_nco.theta_* u_ddc_bank.*u_nco.ahead_q* u_ddc_bank.*u_nco.carry_q*}
  "NCO restart phases" {u_ddc_bank.*u_nco.*} {u_ddc_bank.*u_nco.restart_*}
  "NCO table index to the table read" {u_ddc_bank.*u_nco.*_index_q*} {u_ddc_bank.*u_nco.*_magnitude*}
  "NCO slope products" {u_ddc_bank.*u_nco.*_magnitude* u_ddc_bank.*u_nco.*_error*}
    {u_ddc_bank.*u_nco.*_high_q* u_ddc_bank.*u_nco.*_low_q*}
  "NCO correction" {u_ddc_bank.*u_nco.*} {u_ddc_bank.*u_nco.lo_*}
  "mixer words to the products" {u_ddc_bank.*word_*} {u_ddc_bank.*product_*}
  "NCO output to the mixer products" {u_ddc_bank.*u_nco.lo_*} {u_ddc_bank.*product_*}
  "integrator samples and weights to the products" {u_integrator.*in_*} {u_integrator.*prod_*}
  "drop backlog" {u_result_stream.u_drops.*} {u_result_stream.u_drops.*}
  "reset engine in-flight list" {g_qubit*u_engine.*} {g_qubit*u_engine.u_inflight.list_q*}
  "feedback results to the tracker" {u_feedback.*} {u_tracker.*}
  "tracker centroid updates" {u_tracker.*u_update.*} {u_tracker.*u_update.*}
  "tracker centroids to the boundary unit" {u_tracker.*u_update.*} {u_tracker.u_boundary.*}
  "tracker boundary unit" {u_tracker.u_boundary.*} {u_tracker.u_boundary.*}
  "tracker sets to the qubit state" {u_tracker.u_boundary.*} {u_tracker.*u_state.*}
  "register block and lanes to the tracker" {u_regs.* g_qubit*} {u_tracker.*}
  "tracker to the discriminators and the register block" {u_tracker.*}
    {u_discriminator.* u_regs.* u_result_stream.*}
  "engine window requests to the readout channels" {g_qubit*u_engine.*} {u_readout_if.*}
  "readout channel delay lines" {u_readout_if.*} {u_readout_if.*}
  "decoder port timestamps, queues, FIFO and slice" {u_decoder_port.*} {u_decoder_port.*}
  "feedback results into the decoder port" {u_feedback.*} {u_decoder_port.*}
  "decoder port status and counters to the register block" {u_decoder_port.*} {u_regs.*}
  "down-converter outputs to the trace tap" {u_ddc_bank.*} {u_trace.*}
  "trace unit tap, capture test and word pipeline" {u_trace.*} {u_trace.*}
  "trace status to the register write response" {u_trace.*} {u_regs.*}
  "trace settings and host reads to the trace unit" {u_regs.*} {u_trace.*}
} {
  puts "Unit path: $label"
  report_checks -from $from -to $to -path_count 1 -format end
}

# Paths from the input ports, which end in a register, its enable or a 2:1 select in front of it
puts "Input port paths"
report_checks -from [all_inputs -no_clocks] -path_count 40 -format end
report_checks -from [all_inputs -no_clocks] -path_count 1

write_netlist $out/aq_qcu.v
