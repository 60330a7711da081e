// Register page checker

`include "vmd_defs.vh"

module vmd_regs_page_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        write_valid,
    input logic [11:0] write_offset,
    input logic [31:0] write_data,
    input logic [ 3:0] write_strobe,
    input logic        irq,
    input logic        ctrl_enable,
    input logic        ctrl_abort,
    input logic [63:0] desc_base,
    input logic [ 3:0] desc_size,
    input logic [15:0] desc_prod,
    input logic [15:0] desc_cons,
    input logic [63:0] cpl_base,
    input logic [ 3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons,
    input logic [ 8:0] slice_prbs,
    input logic [ 3:0] weight,
    input logic        sched_busy,
    input logic        desc_cons_inc,
    input logic        cpl_event_valid,
    input logic [31:0] cpl_event_tag,
    input logic [ 7:0] cpl_event_status,
    input logic [ 7:0] cpl_event_detail,
    input logic [31:0] cpl_event_pivot_blocks,
    input logic        abort_done,
    input logic        fatal_valid,
    input logic [ 1:0] fatal_cause,
    input logic [15:0] fatal_index,
    input logic        abort_done_reg,
    input logic        halted_reg,
    input logic [ 1:0] fatal_cause_reg,
    input logic [15:0] fatal_index_reg,
    input logic [ 3:0] irq_status_reg,
    input logic [ 3:0] irq_enable_reg,
    input logic [31:0] last_tag_reg,
    input logic [16:0] last_status_reg,
    input logic [31:0] jobs_count
);

  wire write_ctrl = write_valid && write_offset == `VMD_REG_CTRL;
  wire write_abort = write_ctrl && write_strobe[0] && write_data[`VMD_CTRL_ABORT];
  wire clear_jobs = write_valid && write_offset == `VMD_REG_CNT_CLEAR && write_strobe[0] &&
      write_data[`VMD_CNT_JOBS];
  wire clear_status = write_valid && write_offset == `VMD_REG_IRQ_STATUS;
  wire resize_cpl = write_valid && write_offset == `VMD_REG_CPL_SIZE;
  wire [15:0] cpl_mask = 16'((32'd1 << cpl_size) - 1);
  wire page_quiet = !write_valid && !desc_cons_inc && !cpl_event_valid && !abort_done &&
      !fatal_valid;

  // The line follows the enabled causes of this page
  a_irq_line :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  // Enable and abort change only by a CTRL write to this page or by an event
  a_abort_without_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |-> !ctrl_enable);
  a_enable_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctrl_enable) |-> $past(write_ctrl));
  a_abort_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctrl_abort) |-> $past(write_abort));

  // Events of this context land in the next cycle, whatever the write of that edge
  a_abort_done_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_done |=> !ctrl_enable && !ctrl_abort && abort_done_reg &&
                   irq_status_reg[`VMD_IRQ_ABORT_DONE]);
  a_fatal_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    fatal_valid |=> !ctrl_enable && halted_reg && irq_status_reg[`VMD_IRQ_FATAL] &&
                    fatal_cause_reg == $past(fatal_cause) && fatal_index_reg == $past(fatal_index));
  a_record_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_event_valid |=> irq_status_reg[`VMD_IRQ_JOB_DONE] && last_tag_reg == $past(cpl_event_tag) &&
                        last_status_reg == {$past(cpl_event_pivot_blocks) != 32'd0,
                                            $past(cpl_event_detail), $past(cpl_event_status)});
  a_record_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_event_valid |=> jobs_count == ($past(clear_jobs) ? 32'd1 : $past(jobs_count) + 32'd1));
  a_record_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_event_valid && !resize_cpl |=> cpl_prod == 16'(($past(cpl_prod) + 16'd1) & cpl_mask));

  // A cause falls only by a write of IRQ_STATUS, or by a reset of one cycle
  a_cause_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && |($past(irq_status_reg) & ~irq_status_reg) |-> $past(clear_status));

  // Ring base and size hold while the context is enabled or busy
  a_ring_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_enable || sched_busy |=> $stable(desc_base) && $stable(desc_size) &&
                                  $stable(cpl_base) && $stable(cpl_size));

  // A page without a write or an event keeps every register
  a_page_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    page_quiet |=> $stable({ctrl_enable, ctrl_abort, desc_base, desc_size, desc_prod, desc_cons,
                            cpl_base, cpl_size, cpl_prod, cpl_cons, slice_prbs, weight,
                            abort_done_reg, halted_reg, fatal_cause_reg, fatal_index_reg,
                            irq_status_reg, irq_enable_reg, last_tag_reg, last_status_reg,
                            jobs_count}));

  // WEIGHT never reaches the scheduler as zero
  a_weight_nonzero : assert property (@(posedge clk) disable iff (!rst_n) weight != 4'd0);

endmodule
