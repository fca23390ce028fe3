// Filter-engine model
`include "jv_defs.vh"

module jv_filter_model
  import jv_tb_pkg::*;
#(
  parameter string NAME = "flt",
  parameter bit QUIET = 1'b0
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        s_done_tvalid,
  output logic                        s_done_tready,
  input  logic [`JV_DONE_DATA_W-1:0]  s_done_tdata,
  output logic                        m_ref_tvalid,
  input  logic                        m_ref_tready,
  output logic [`JV_REF_DATA_W-1:0]   m_ref_tdata
);

  typedef struct {
    int index;
    int row;
    bit last;
    bit spurious;
    longint unsigned ready_cycle;
  } report_t;

  typedef struct {
    logic [`JV_DONE_DATA_W-1:0] data;
    longint unsigned cycle;
  } done_entry_t;

  typedef struct {
    int width;
    int height;
  } geometry_t;

  // Knobs
  int stall_permille;
  int delay_min;
  int delay_max;
  int gap_permille;
  bit withhold;
  bit early_next;
  bit check_order;
  bit verbose;
  geometry_t default_geometry;
  geometry_t geometry_of [int];

  // Results
  done_entry_t done_log [$];
  report_t sent_log [$];
  longint unsigned done_count;
  longint unsigned abort_count;
  longint unsigned error_flag_count;
  longint unsigned reports_sent;
  int errors;

  // The report now presented, for a testbench that copies rows to the reference first
  event report_event;
  int report_index;
  int report_row;
  bit report_last;

  // State
  longint unsigned cycle;
  jv_rng rng;
  report_t reports [$];
  longint unsigned last_ready;
  bit in_picture;
  int current_index;
  int next_address;
  int columns;
  int rows;
  int pending_row;
  logic tready_reg;
  logic ref_valid_reg;

  assign s_done_tready = tready_reg & rst_n;
  assign m_ref_tvalid = ref_valid_reg & rst_n;

  initial begin
    rng = new(NAME);
    stall_permille = jv_plusarg_int({NAME, "_stall"}, 100);
    delay_min = jv_plusarg_int({NAME, "_delay_min"}, 20);
    delay_max = jv_plusarg_int({NAME, "_delay_max"}, 200);
    gap_permille = jv_plusarg_int({NAME, "_gap"}, 100);
    withhold = jv_plusarg_int({NAME, "_withhold"}, 0) != 0;
    early_next = jv_plusarg_int({NAME, "_early_next"}, 0) != 0;
    check_order = jv_plusarg_int({NAME, "_check"}, 1) != 0;
    verbose = jv_plusarg_int({NAME, "_verbose"}, 0) != 0;
    default_geometry.width = jv_plusarg_int({NAME, "_width"}, 0);
    default_geometry.height = jv_plusarg_int({NAME, "_height"}, 0);
    cycle = 0;
    done_count = 0;
    abort_count = 0;
    error_flag_count = 0;
    reports_sent = 0;
    errors = 0;
    report_index = 0;
    report_row = 0;
    report_last = 0;
    reset_state();
  end

  // ---------------------------------------------------------------------------------------------
  // Knob tasks
  // ---------------------------------------------------------------------------------------------

  // Picture size in luma samples for every picture without a size of its own
  function automatic void set_picture_size(int width, int height);
    default_geometry.width = width;
    default_geometry.height = height;
  endfunction

  function automatic void set_picture_size_for(int index, int width, int height);
    geometry_t geometry;
    geometry.width = width;
    geometry.height = height;
    geometry_of[index] = geometry;
  endfunction

  function automatic void set_delay(int low, int high);
    delay_min = low;
    delay_max = high;
  endfunction

  function automatic void set_withhold(bit value);
    withhold = value;
  endfunction

  function automatic void set_early_next(bit value);
    early_next = value;
  endfunction

  // Queue a report of any picture and row, sent after the reports queued before it
  function automatic void inject_report(int index, int row, bit last);
    report_t report;
    report.index = index;
    report.row = row;
    report.last = last;
    report.spurious = 1'b1;
    report.ready_cycle = last_ready;
    reports.push_back(report);
  endfunction

  // Queue a report of any picture and row ahead of every report not yet presented, ready at once
  function automatic void inject_report_first(int index, int row, bit last);
    report_t report;
    report.index = index;
    report.row = row;
    report.last = last;
    report.spurious = 1'b1;
    report.ready_cycle = cycle;
    if (ref_valid_reg && reports.size() > 0) reports.insert(1, report);
    else reports.push_front(report);
  endfunction

  task automatic wait_reports_drained();
    while (reports.size() != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Done records
  // ---------------------------------------------------------------------------------------------

  function automatic void complain(string text);
    if (!check_order) return;
    errors++;
    if (!QUIET) $error("%s: %s", NAME, text);
    else if (verbose) $display("%s: %s", NAME, text);
  endfunction

  function automatic void reset_state();
    reports.delete();
    last_ready = 0;
    in_picture = 1'b0;
    current_index = -1;
    next_address = 0;
    columns = 0;
    rows = 0;
    pending_row = -1;
  endfunction

  function automatic void schedule(int index, int row, bit last);
    report_t report;
    longint unsigned ready = cycle + longint'(rng.range(delay_min, delay_max));
    if (ready < last_ready) ready = last_ready;
    last_ready = ready;
    report.index = index;
    report.row = row;
    report.last = last;
    report.spurious = 1'b0;
    report.ready_cycle = ready;
    reports.push_back(report);
    if (early_next) begin
      report.index = (index + 1) % 256;
      report.spurious = 1'b1;
      reports.push_back(report);
    end
  endfunction

  function automatic void start_picture(int index);
    geometry_t geometry = geometry_of.exists(index) ? geometry_of[index] : default_geometry;
    in_picture = 1'b1;
    current_index = index;
    next_address = 0;
    columns = jv_ctu_columns(geometry.width);
    rows = jv_ctu_rows(geometry.height);
    pending_row = -1;
  endfunction

  function automatic void take_done(logic [`JV_DONE_DATA_W-1:0] data);
    done_entry_t entry;
    int index = int'(data[`JV_DONE_PIC]);
    int address = int'(data[`JV_DONE_ADDR]);
    int column = int'(data[`JV_DONE_COL]);
    int row = int'(data[`JV_DONE_ROW]);
    bit last = data[`JV_DONE_LAST];
    entry.data = data;
    entry.cycle = cycle;
    done_log.push_back(entry);

    // An abort record ends the picture, and rows not yet complete are never reported
    if (data[`JV_DONE_ABORT]) begin
      abort_count++;
      if (address != 0 || column != 0 || row != 0) begin
        complain($sformatf("abort record of picture %0d carries address %0d column %0d row %0d", index, address,
                           column, row));
      end
      if (in_picture && index != current_index) begin
        complain($sformatf("abort record of picture %0d while picture %0d runs", index, current_index));
      end
      in_picture = 1'b0;
      pending_row = -1;
      return;
    end

    done_count++;
    if (data[`JV_DONE_ERROR]) error_flag_count++;
    if (!in_picture || index != current_index) begin
      if (in_picture) complain($sformatf("picture %0d starts before picture %0d ends", index, current_index));
      start_picture(index);
    end

    // Check the CTU order and the fields against the picture size
    if (address != next_address) complain($sformatf("done record of CTU %0d, expected %0d", address, next_address));
    next_address = address + 1;
    if (columns > 0) begin
      if (column != address % columns || row != address / columns) begin
        complain($sformatf("done record of CTU %0d has column %0d row %0d", address, column, row));
      end
      if (last != (address == columns * rows - 1)) begin
        complain($sformatf("done record of CTU %0d has last flag %0d", address, last));
      end
    end

    // Schedule the report of a finished row
    if (columns > 0) begin
      if (column == columns - 1 || last) schedule(index, row, last || row == rows - 1);
    end else begin
      // Without a picture size, a row is known finished only when the next one starts
      if (pending_row >= 0 && row != pending_row) schedule(index, pending_row, 1'b0);
      pending_row = row;
      if (last) begin
        schedule(index, row, 1'b1);
        pending_row = -1;
      end
    end
    if (last) in_picture = 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_state();
      tready_reg <= 1'b0;
      ref_valid_reg <= 1'b0;
    end else begin
      automatic bit busy = ref_valid_reg;

      if (s_done_tvalid && tready_reg) take_done(s_done_tdata);

      // Send reports in order
      if (ref_valid_reg && m_ref_tready) begin
        sent_log.push_back(reports.pop_front());
        reports_sent++;
        busy = 1'b0;
      end
      if (!busy) begin
        if (!withhold && reports.size() > 0 && reports[0].ready_cycle <= cycle &&
            !rng.chance(gap_permille)) begin
          report_index = reports[0].index;
          report_row = reports[0].row;
          report_last = reports[0].last;
          if (!reports[0].spurious) ->report_event;
          if (verbose) $display("%s: report picture %0d row %0d last %0d", NAME, report_index, report_row,
                                report_last);
          ref_valid_reg <= 1'b1;
          m_ref_tdata <= jv_ref_record(report_index, report_row, report_last);
        end else begin
          ref_valid_reg <= 1'b0;
        end
      end

      tready_reg <= !rng.chance(stall_permille);
    end
  end

endmodule
