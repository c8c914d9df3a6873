# Layout constraints of one unit

set clock_period 2083
set port_delay_max 417
set port_delay_min 42

# Clock uncertainty between units
set unit_uncertainty 50

# Time left to this side of a port between units. At WC a flop, the inverter after its QN pin and the port
# buffer take about 160 ps, and the rest covers the skew to the reference flop. A select after flops gets 150 ps
# more.
set flop_budget 200
set select_budget 350

# Time left to the far side of the tag checker's ports toward the coherent port that keep the default budget there.
# The coherent port's layout fits its side of them within this share, which only the joined timing checks, and the
# tag checker keeps the rest of the period.
set far_budget 1100

# Unit
if {![info exists ::env(PNR_UNIT)] || $::env(PNR_UNIT) eq ""} {
  error "qd_unit.sdc: PNR_UNIT names no unit"
}
set unit $::env(PNR_UNIT)

# Clock
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Reference of the port delays
# The flops on the far side of each port sit on the same chip clock tree as this unit's own, so the port delays
# count from the clock's arrival at one flop of the unit and follow the tree's insertion delay at each corner once
# it is built. Synthesis has no tree and times the ports from the ideal clock.
set reference_options {}
set clock_sinks {}
foreach pin [all_registers -clock clk -clock_pins] {
  lappend clock_sinks [list [get_full_name $pin] $pin]
}
if {[llength $clock_sinks] > 0} {
  set reference_options [list -reference_pin [lindex [lsort -index 0 $clock_sinks] 0 1]]
}

# Port groups of each unit
# reg_out ports leave a flop, and reg_in ports are driven by one in another unit. sel_out ports are selected
# after flops by a reg_in port (a registered pop or debit), and sel_in ports are driven by them. far_in and far_out
# ports meet a port of the other unit that keeps the default delays. Ports between units that fit none of these,
# and the pins of the adapter, keep the default delays.
# The transmit queues' valid bits, fit fields and head payload toward the packer leave flops. At the home the
# DAT valid bits are also gated by the tag checker's registered pass flags, which arrive at the flop budget, so
# the coherent port's valid bits take the select budget that the packer gives src_pk_valid.
set port_groups {
  qd_lsm {
    reg_out {lsm_flt_sts lsm_flt_evt lsm_tx_adv lsm_rx_valid_r1 lsm_rx_half1_r1 lsm_rx_data_r1 lsm_rp_active
             lsm_rp_flush lsm_rp_sync_valid lsm_rp_ack_hold lsm_rp_sync_seq lsm_crd_snap lsm_crd_load_valid
             lsm_crd_load_pool lsm_crd_load_count lsm_crd_clear lsm_up_flush lsm_pk_flush lsm_cp_active
             lsm_cp_link_reset lsm_cp_closed}
    reg_in  {role cfg cc_lsm_valid_s5 cc_lsm_half1_s5 cc_lsm_data_s5 rp_lsm_next_seq rp_lsm_empty
             rp_lsm_retrain_req rp_lsm_fatal rp_lsm_bad_stream crd_lsm_init crd_lsm_overflow rp_lsm_tx_next
             rp_lsm_acked crd_lsm_ret_pending cp_lsm_idle ax_lsm_idle st_lsm_idle cp_lsm_overflow
             ax_lsm_overflow st_lsm_overflow}
  }
  qd_rply {
    reg_out {rp_lsm_next_seq rp_lsm_tx_next rp_lsm_acked rp_lsm_empty rp_lsm_retrain_req rp_lsm_fatal
             rp_cc_valid_s3 rp_cc_ack_s4 rp_cc_nak_s4 rp_lsm_bad_stream rp_flt_evt}
    reg_in  {lsm_tx_adv cfg_rp_timeout lsm_rp_active lsm_rp_flush lsm_rp_sync_valid lsm_rp_ack_hold
             lsm_rp_sync_seq pk_rp_valid_s3 pk_rp_half1_s3 pk_rp_data_s3 lsm_rp_rx_valid_r1 lsm_rp_rx_half1_r1
             lsm_rp_rx_hdr_r1 cc_rx_valid_r3 cc_rx_half1_r3 cc_rx_good_r3}
  }
  qd_crc {
    reg_out {cc_lsm_valid_s5 cc_lsm_half1_s5 cc_lsm_data_s5 cc_rx_valid_r3 cc_rx_half1_r3 cc_rx_good_r3}
    reg_in  {lsm_cc_tx_adv rp_cc_valid_s3 rp_cc_ack_s4 rp_cc_nak_s4 lsm_cc_rx_valid_r1
             lsm_cc_rx_half1_r1 lsm_cc_rx_data_r1}
  }
  qd_rxup {
    reg_out {up_rx_valid up_rx_commit up_crd_ret_valid up_crd_ret up_crd_partial up_lsm_bad_encoding}
    reg_in  {lsm_up_valid_r1 lsm_up_half1_r1 lsm_up_data_r1 lsm_up_flush}
  }
  qd_txpk {
    reg_out {pk_src_pop pk_crd_debit pk_rp_valid_s3 pk_rp_half1_s3 pk_rp_data_s3}
    sel_out {pk_crd_held}
    reg_in  {lsm_tx_adv lsm_pk_flush cfg_weight_proto cfg_weight_coh crd_pk_ret crd_pk_ret_pending src_pk_fit
             src_pk_msg}
    sel_in  {src_pk_valid crd_pk_avail}
  }
  qd_crd {
    reg_out {crd_pk_ret crd_pk_ret_pending crd_lsm_init crd_lsm_overflow}
    reg_in  {role pk_crd_debit up_crd_ret_valid up_crd_ret up_crd_partial cp_crd_free cp_crd_avail lsm_crd_snap
             lsm_crd_load_valid lsm_crd_load_pool lsm_crd_load_count lsm_crd_clear}
    sel_in  {pk_crd_held}
    sel_out {crd_pk_avail}
  }
  qd_cport {
    reg_out {cp_pk_fit cp_pk_msg cp_crd_free cp_crd_avail cp_lsm_idle cp_lsm_overflow}
    reg_in  {role pk_cp_pop up_rx_valid up_rx_commit lsm_cp_active lsm_cp_link_reset lsm_cp_closed mc_req_ready
             mc_rdat_pass mc_rdat_zero mc_rdat_status mc_rdat_atag}
    sel_out {cp_pk_valid}
  }
  qd_axib {
    reg_out {ax_crd_free ax_crd_avail ax_lsm_idle ax_lsm_overflow ax_pk_valid ax_pk_fit ax_pk_msg}
    reg_in  {pk_ax_pop up_rx_valid up_rx_commit lsm_ax_link_reset lsm_ax_closed}
  }
  qd_strm {
    reg_out {st_crd_free st_crd_avail st_lsm_idle st_lsm_overflow st_pk_valid st_pk_fit st_pk_msg}
    reg_in  {pk_st_pop up_st_valid up_st_commit lsm_st_link_reset lsm_st_closed}
  }
  qd_tagx {
    reg_out {tx_cp_req_ready tx_cp_rdat_pass tx_cp_rdat_zero tx_cp_rdat_status tx_cp_rdat_atag tx_tc_look_valid
             tx_tc_look tx_flt_fault_valid tx_flt_fault tx_flt_evt}
    reg_in  {role flt_tag_cfg tc_tx_look_ready tc_tx_done_valid tc_tx_done tc_tx_acc_valid tc_tx_acc}
    far_in  {cp_tx_req_valid cp_tx_req cp_tx_cmp_ready cp_tx_rdat_ready}
    far_out {tx_cp_cmp_valid tx_cp_cmp tx_cp_rdat_valid tx_cp_rdat}
  }
  qd_tagc {
    reg_out {tc_tx_look_ready tc_tx_done_valid tc_tx_done tc_tx_acc_valid tc_tx_acc tc_flt_evt tc_flt_rop_busy}
    reg_in  {role flt_tag_cfg flt_tc_rop tx_tc_look_valid tx_tc_look}
  }
  qd_flt {
    reg_out {flt_cfg flt_tag_cfg flt_tc_rop_valid flt_tc_rop}
    reg_in  {role lsm_flt_sts lsm_flt_evt rp_flt_evt tx_flt_fault_valid tx_flt_fault tx_flt_evt tc_flt_evt
             tc_flt_rop_busy}
  }
  qd_reset {
    reg_out {role}
  }
}

if {![dict exists $port_groups $unit]} {
  error "qd_unit.sdc: no port groups for unit $unit"
}

# Pins of the adapter that meet a unit port with no gate between and that the top level reads nowhere else. Their
# far side lies outside the adapter, where the joined timing run adds no uncertainty, so they keep the plain minimum
# delay. Every other port but clk is between units.
set adapter_pins {
  qd_cport {rq_req rq_snp_ready rq_snp rq_cmp_ready rq_cmp rq_srsp_valid rq_srsp_ready rq_srsp rq_rdat_ready
            rq_rdat rq_sdat_valid rq_sdat_ready rq_sdat mc_snp mc_srsp_ready mc_srsp mc_sdat_ready mc_sdat}
  qd_axib {s_axi_awid s_axi_awaddr s_axi_awlen s_axi_awsize s_axi_awburst s_axi_awlock s_axi_awcache
           s_axi_awprot s_axi_awqos s_axi_awregion s_axi_wvalid s_axi_wready s_axi_wdata s_axi_wstrb
           s_axi_wlast s_axi_bready s_axi_bid s_axi_bresp s_axi_arid s_axi_araddr s_axi_arlen s_axi_arsize
           s_axi_arburst s_axi_arlock s_axi_arcache s_axi_arprot s_axi_arqos s_axi_arregion s_axi_rready
           s_axi_rid s_axi_rdata s_axi_rresp s_axi_rlast m_axi_awready m_axi_awid m_axi_awaddr m_axi_awlen
           m_axi_awsize m_axi_awburst m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awqos m_axi_awregion
           m_axi_wready m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_bvalid m_axi_bready m_axi_bid m_axi_bresp
           m_axi_arready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arlock
           m_axi_arcache m_axi_arprot m_axi_arqos m_axi_arregion m_axi_rvalid m_axi_rready m_axi_rid
           m_axi_rdata m_axi_rresp m_axi_rlast}
  qd_strm {st_in_data st_in_last st_in_bytes st_out_ready st_out_data st_out_last st_out_bytes}
  qd_tagx {mc_req_ready mc_req mc_cmp_valid mc_cmp_ready mc_cmp mc_rdat_valid mc_rdat_ready mc_rdat}
  qd_tagc {tl_req_write tl_req_addr tl_req_data tl_rdata}
  qd_lsm {phy_tx_data phy_tx_valid phy_rx_data phy_rx_valid phy_link_up phy_width_x8 phy_retrain_req
          phy_retrain_ack sb_tx_msg sb_tx_valid sb_tx_ready sb_rx_msg sb_rx_valid}
  qd_flt {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb apb_pprot apb_prdata apb_pready
          apb_pslverr irq}
  qd_reset {rst_n role_home}
}

# Budgets of the groups, as input or output delay
set group_delays [dict create \
  reg_in  [list input $flop_budget] \
  reg_out [list output [expr {$clock_period - $flop_budget}]] \
  sel_in  [list input $select_budget] \
  sel_out [list output [expr {$clock_period - $select_budget}]] \
  far_in  [list input $far_budget] \
  far_out [list output $far_budget]]

# Collect each group's ports. A name that matches no port of its direction, or a port in two groups, stops the
# run, so a renamed port cannot fall back to the default delays unnoticed.
set grouped [dict create]
set group_ports [dict create]
dict for {group names} [dict get $port_groups $unit] {
  if {![dict exists $group_delays $group]} {
    error "qd_unit.sdc: $unit names the unknown group $group"
  }
  set direction [lindex [dict get $group_delays $group] 0]
  set ports {}
  foreach name $names {
    set matched [get_ports -quiet $name]
    if {[llength $matched] == 0} {
      set matched [get_ports -quiet "${name}\[*\]"]
    }
    if {[llength $matched] == 0} {
      error "qd_unit.sdc: $unit has no port $name (group $group)"
    }
    foreach port $matched {
      set port_name [get_full_name $port]
      if {[get_property $port direction] ne $direction} {
        error "qd_unit.sdc: $port_name of $unit is not an $direction (group $group)"
      }
      if {[dict exists $grouped $port_name]} {
        error "qd_unit.sdc: $port_name of $unit is in groups [dict get $grouped $port_name] and $group"
      }
      dict set grouped $port_name $group
      lappend ports $port
    }
  }
  dict set group_ports $group $ports
}

# Collect the unit's pins of the adapter. A name that matches no port stops the run.
set chip_ports {}
if {[dict exists $adapter_pins $unit]} {
  foreach name [dict get $adapter_pins $unit] {
    set matched [get_ports -quiet $name]
    if {[llength $matched] == 0} {
      set matched [get_ports -quiet "${name}\[*\]"]
    }
    if {[llength $matched] == 0} {
      error "qd_unit.sdc: $unit has no port $name (pins of the adapter)"
    }
    lappend chip_ports {*}$matched
  }
}

# Default delays, a fifth of the period on the far side of every other port
# The units' reset comes from the reset unit, so it is timed like any other input. The adapter's rst_n, which only
# the reset unit reads, is timed the same way, so recovery and removal at its synchronizer are checked.
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max $port_delay_max -clock clk {*}$reference_options $inputs
set_input_delay -min $port_delay_min -clock clk {*}$reference_options $inputs
set_output_delay -max $port_delay_max -clock clk {*}$reference_options [all_outputs]
set_output_delay -min $port_delay_min -clock clk {*}$reference_options [all_outputs]

# Lower the minimum delay of the ports between units by their uncertainty, as set_clock_uncertainty takes no port
set port_hold_min [expr {$port_delay_min - $unit_uncertainty}]
set between_inputs [delete_from_list $inputs $chip_ports]
set between_outputs [delete_from_list [all_outputs] $chip_ports]
if {[llength $between_inputs] > 0} {
  set_input_delay -min $port_hold_min -clock clk {*}$reference_options $between_inputs
}
if {[llength $between_outputs] > 0} {
  set_output_delay -min $port_hold_min -clock clk {*}$reference_options $between_outputs
}

# Group budgets over the defaults
dict for {group ports} $group_ports {
  lassign [dict get $group_delays $group] direction delay
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock clk {*}$reference_options $ports
  } else {
    set_output_delay -max $delay -clock clk {*}$reference_options $ports
  }
}
