# 400 MHz at the slow corner; times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold takes 25 ps rather than the setup figure. That is the register to
# register skew the clock tree reaches in these units (21 ps in the checker),
# and a propagated clock already carries the rest after the tree is built.
set_clock_uncertainty -hold 25 [get_clocks clk]

# PORT BUDGETS
# A block laid out whole, and every port of a unit that is also a port of the
# engine, sees the top's budget of a fifth of the period outside.
set top_budget 500
set top_ports {s_axil_* m_axi_* entropy_valid_i entropy_ready_o entropy_data_i irq_o}

# A port that faces another unit gets its share of the crossing. The driving
# unit must have the signal at its port by the handover time h (output delay
# 2,450 - h), and the receiving unit takes it from h + 50 (input delay). The two
# add up to the period and leave 50 ps for the top's gates and wires, provided
# that both units see one clock edge at their clock pins. Unlisted ports hand
# over at 1,200 ps. The listed times come from a first layout of the units, and
# the lane takes the butterfly array's ports.
set handover_default 1200
set handover {
  450 {
    ond_checker    {abort_o idle_fault_o tw_rd_data_i}
    ond_dma        {abort_i commit_done_o commit_status_o record_fault_o xfer_done_o xfer_status_o}
    ond_host       {idle_fault_i job_o job_fault_o job_valid_o record_fault_i result_i
                    result_valid_i}
    ond_param_gen  {done_o ok_o}
    ond_seq        {chk_abort_i commit_done_i commit_status_i dma_abort_o imm_x_o imm_y_o
                    job_i job_fault_i job_valid_i lane_ctrl_o pg_done_i pg_ok_i result_o
                    result_valid_o xfer_done_i xfer_status_i}
    ond_twiddle    {chk_rd_data_o rd_data_o}
    ond_bfly_array {ctrl_i imm_x_i imm_y_i twiddle_i}
    ond_chk_group  {in_first_i in_log_groups_i}
  }
  575 {
    ond_scratchpad {scrub_busy_o}
    ond_seq        {sp_scrub_busy_i}
  }
  600 {
    ond_dma        {xfer_req_i xfer_req_valid_i}
    ond_scratchpad {rd_w_data_o rd_x_data_o rd_y_data_o}
    ond_seq        {xfer_req_o xfer_req_valid_o}
    ond_bfly_array {group_w_i group_x_i group_y_i}
  }
  650 {
    ond_dma        {ld_data_o}
    ond_seq        {ld_data_i}
  }
  800 {
    ond_checker    {cmd_ready_o job_active_i}
    ond_dma        {desc_req_valid_i ld_valid_o rec_done_o rec_done_resp_o rec_req_valid_i
                    st_valid_i}
    ond_host       {desc_req_valid_o rec_done_i rec_done_resp_i rec_req_valid_o}
    ond_param_gen  {const_wr_o tw_wr_o}
    ond_seq        {chk_cmd_ready_i job_active_o ld_valid_i st_valid_o tw_const_i tw_rd_o
                    tw_set_valid_i}
    ond_twiddle    {const_o const_wr_i rd_i set_valid_o wr_i}
  }
  900 {
    ond_host       {job_ready_i}
    ond_seq        {job_ready_o}
  }
  1150 {
    ond_checker    {idle_o}
    ond_seq        {chk_idle_i}
  }
  1275 {
    ond_checker    {log_n_i}
    ond_seq        {chk_log_n_o}
  }
  1300 {
    ond_dma        {stage_clear_i}
    ond_seq        {stage_clear_o}
  }
  1325 {
    ond_checker    {cmd_valid_i}
    ond_seq        {chk_cmd_valid_o}
  }
  1500 {
    ond_checker    {tap_wr_data0_i tap_wr_data1_i}
    ond_dma        {st_data_i st_poison_i st_residue_i}
    ond_param_gen  {lane_out0_i lane_out1_i}
    ond_scratchpad {wr0_data_i wr1_data_i}
    ond_seq        {lane_out0_i lane_out1_i}
    ond_bfly_array {out0_o out1_o}
  }
  1600 {
    ond_checker    {set_i}
    ond_dma        {ld_ready_i progress_o}
    ond_scratchpad {ecc_corrected_o err_ecc_slots_o}
    ond_seq        {chk_set_o dma_progress_i ld_ready_o sp_ecc_corrected_i sp_ecc_slots_i
                    tw_ecc_corrected_i tw_ecc_sets_i}
    ond_twiddle    {ecc_corrected_o err_ecc_sets_o}
  }
  1700 {
    ond_checker    {p_i p_inv_neg_i}
    ond_seq        {chk_p_o chk_p_inv_neg_o}
  }
  1850 {
    ond_dma        {commit_i}
    ond_seq        {commit_o}
  }
  1950 {
    ond_checker    {tw_rd_index_o tw_rd_set_o}
    ond_twiddle    {chk_rd_index_i chk_rd_set_i}
  }
}

set design $::env(DESIGN_NAME)
if {$design eq "ond_bfly_lane"} {
  set design ond_bfly_array
}
set units {}
foreach {time lists} $handover {
  set units [lsort -unique [concat $units [dict keys $lists]]]
}

proc set_port_budget {ports input_delay output_delay} {
  set inputs [get_ports -quiet -filter "direction == input" $ports]
  set outputs [get_ports -quiet -filter "direction == output" $ports]
  if {[llength $inputs] > 0} {
    set_input_delay -max $input_delay -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $output_delay -clock clk $outputs
  }
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $top_budget -clock clk $data_inputs
set_output_delay -max $top_budget -clock clk [all_outputs]
if {$design in $units} {
  set unit_ports {}
  foreach port [concat $data_inputs [all_outputs]] {
    set name [get_name $port]
    if {$name eq "rst_ni"} {
      continue
    }
    set facing_top 0
    foreach pattern $top_ports {
      if {[string match $pattern $name]} {
        set facing_top 1
      }
    }
    if {!$facing_top} {
      lappend unit_ports $port
    }
  }
  set_port_budget $unit_ports [expr {$handover_default + 50}] \
    [expr {$clock_period - 50 - $handover_default}]
  foreach {time lists} $handover {
    if {[dict exists $lists $design]} {
      set ports {}
      foreach name [dict get $lists $design] {
        lappend ports {*}[get_ports $name]
      }
      set_port_budget $ports [expr {$time + 50}] [expr {$clock_period - 50 - $time}]
    }
  }
}

# Minimum delays give no hold credit. Inputs may change at the edge, and
# outputs must hold 25 ps past it, which with the hold uncertainty covers 50 ps
# of skew between the clock pins of two units.
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -min -25 -clock clk [all_outputs]

# The reset stays timed here. The flow buffers its net during placement, so
# recovery and removal at the register pins are checked from then on.
