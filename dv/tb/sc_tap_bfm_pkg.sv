// TAP bus-functional model

package sc_tap_bfm_pkg;
  import sc_pkg::*;

  class tap_bfm;
    localparam int unsigned POLL_LIMIT = 200;
    localparam int unsigned STATUS_REFRESH_TCK = 16;

    virtual sc_top_if vif;
    realtime tck_half;
    logic [IR_WIDTH-1:0] current_ir;
    int unsigned access_count;

    function new(virtual sc_top_if vif, realtime tck_half);
      this.vif      = vif;
      this.tck_half = tck_half;
      current_ir    = IR_IDCODE;
      access_count  = 0;
      vif.tck       = 1'b0;
      vif.trst_n    = 1'b0;
      vif.tms       = 1'b1;
      vif.tdi       = 1'b0;
    endfunction

    // One TCK cycle, inputs set after the falling edge and TDO sampled at the rising edge
    task automatic clock(input bit tms, input bit tdi, output bit tdo);
      vif.tms = tms;
      vif.tdi = tdi;
      #(tck_half);
      tdo     = vif.tdo;
      vif.tck = 1'b1;
      #(tck_half);
      vif.tck = 1'b0;
    endtask

    task automatic clock_tms(input bit tms);
      bit unused;
      clock(tms, 1'b0, unused);
    endtask

    // Pulse TRST, then move to Run-Test/Idle in the first TCK after it
    task automatic trst_pulse(input int unsigned cycles);
      vif.trst_n = 1'b0;
      repeat (cycles) clock_tms(1'b1);
      vif.trst_n = 1'b1;
      current_ir = IR_IDCODE;
      clock_tms(1'b0);
    endtask

    // The power-on reset leaves the controller in Test-Logic-Reset with
    // IDCODE, so move to Run-Test/Idle as after TRST
    task automatic power_on_done();
      current_ir = IR_IDCODE;
      clock_tms(1'b0);
    endtask

    task automatic idle(input int unsigned cycles);
      repeat (cycles) clock_tms(1'b0);
    endtask

    // Load the instruction register from Run-Test/Idle and return there
    task automatic ir_scan(input logic [IR_WIDTH-1:0] ir, output logic [IR_WIDTH-1:0] captured);
      bit tdo;
      clock_tms(1'b1);
      clock_tms(1'b1);
      clock_tms(1'b0);
      clock_tms(1'b0);
      for (int i = 0; i < IR_WIDTH; i++) begin
        clock(i == IR_WIDTH - 1, ir[i], tdo);
        captured[i] = tdo;
      end
      clock_tms(1'b1);
      clock_tms(1'b0);
      current_ir = ir;
    endtask

    task automatic select(input logic [IR_WIDTH-1:0] ir);
      logic [IR_WIDTH-1:0] captured;
      if (current_ir != ir) begin
        ir_scan(ir, captured);
        if (captured != IR_CAPTURE)
          $fatal(1, "tap: Capture-IR gave %h, expected %h", captured, IR_CAPTURE);
      end
    endtask

    // Move from Run-Test/Idle to Shift-DR
    task automatic enter_shift_dr();
      clock_tms(1'b1);
      clock_tms(1'b0);
      clock_tms(1'b0);
    endtask

    // Scan a data register of up to 256 bits from Run-Test/Idle and return there
    task automatic dr_scan(input int unsigned length, input logic [255:0] data_in,
                           output logic [255:0] data_out);
      bit tdo;
      data_out = '0;
      enter_shift_dr();
      for (int i = 0; i < length; i++) begin
        clock(i == length - 1, data_in[i], tdo);
        data_out[i] = tdo;
      end
      clock_tms(1'b1);
      clock_tms(1'b0);
    endtask

    // Shift one access through CONFIG or LBIST and return the captured result
    task automatic access_scan(input logic [IR_WIDTH-1:0] ir,
                               input logic [REG_DR_WIDTH-1:0] request,
                               output logic [REG_DR_WIDTH-1:0] result);
      logic [255:0] data_out;
      select(ir);
      dr_scan(REG_DR_WIDTH, 256'(request), data_out);
      result = data_out[REG_DR_WIDTH-1:0];
    endtask

    // Shift an access and stop in Pause-DR, so its Update-DR can be timed
    task automatic access_pause(input logic [IR_WIDTH-1:0] ir,
                                input logic [REG_DR_WIDTH-1:0] request);
      bit tdo;
      select(ir);
      enter_shift_dr();
      for (int i = 0; i < REG_DR_WIDTH; i++) clock(i == REG_DR_WIDTH - 1, request[i], tdo);
      clock_tms(1'b0);
    endtask

    // Leave Pause-DR through Exit2-DR and Update-DR to Run-Test/Idle. The
    // time returned is the falling TCK edge in Update-DR.
    task automatic pause_update(output realtime update_time);
      clock_tms(1'b1);
      clock_tms(1'b1);
      update_time = $realtime;
      clock_tms(1'b0);
    endtask

    // Poll the access that Update-DR sent and return its error bit
    task automatic access_finish(input logic [IR_WIDTH-1:0] ir, output bit error);
      logic [REG_DR_WIDTH-1:0] result;
      poll_done(ir, result);
      if (result[35]) $fatal(1, "tap: access from Pause-DR was dropped");
      error = result[33];
      access_count++;
    endtask

    // Poll with no-access scans until the done bit is set
    task automatic poll_done(input logic [IR_WIDTH-1:0] ir, output logic [REG_DR_WIDTH-1:0] result);
      logic [REG_DR_WIDTH-1:0] request;
      request     = '0;
      request[39] = 1'b1;
      for (int i = 0; i < POLL_LIMIT; i++) begin
        access_scan(ir, request, result);
        if (result[32]) return;
      end
      $fatal(1, "tap: access not done after %0d polls, last capture %h", POLL_LIMIT, result);
    endtask

    // Register access with done polling
    task automatic reg_access(input logic [IR_WIDTH-1:0] ir, input bit write,
                              input logic [REG_ADDR_WIDTH-1:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error);
      logic [REG_DR_WIDTH-1:0] result;
      access_scan(ir, {1'b0, write, addr, wdata}, result);
      poll_done(ir, result);
      if (result[35]) $fatal(1, "tap: access to %h was dropped", addr);
      rdata = result[31:0];
      error = result[33];
      access_count++;
    endtask

    task automatic config_write(input logic [REG_ADDR_WIDTH-1:0] addr, input logic [31:0] wdata);
      logic [31:0] rdata;
      bit error;
      reg_access(IR_CONFIG, 1'b1, addr, wdata, rdata, error);
      if (error) $fatal(1, "tap: CONFIG write %h <= %h refused", addr, wdata);
    endtask

    task automatic config_read(input logic [REG_ADDR_WIDTH-1:0] addr, output logic [31:0] rdata);
      bit error;
      reg_access(IR_CONFIG, 1'b0, addr, '0, rdata, error);
      if (error) $fatal(1, "tap: CONFIG read %h refused", addr);
    endtask

    // Capture the STATUS snapshot. The snapshot handshake needs TCK edges, so
    // idle cycles run first to bring a snapshot across after a quiet TAP.
    task automatic status_read(output logic [STATUS_DR_WIDTH-1:0] status);
      logic [255:0] data_out;
      select(IR_STATUS);
      idle(STATUS_REFRESH_TCK);
      dr_scan(STATUS_DR_WIDTH, '0, data_out);
      status = data_out[STATUS_DR_WIDTH-1:0];
    endtask

    // Stream nibbles through CWDATA in one Shift-DR, returns the capture bits.
    // With trst_at in range, TRST is pulsed after two bits of that nibble and
    // the controller is left in Run-Test/Idle.
    task automatic cwdata_stream(input nibble_t nibbles[$], input int trst_at,
                                 output logic [3:0] capture);
      bit tdo;
      int unsigned count;
      count   = nibbles.size();
      capture = '0;
      if (count == 0) return;
      select(IR_CWDATA);
      enter_shift_dr();
      for (int n = 0; n < count; n++) begin
        for (int b = 0; b < 4; b++) begin
          if (n == trst_at && b == 2) begin
            trst_pulse(3);
            return;
          end
          clock((n == count - 1) && (b == 3), nibbles[n][b], tdo);
          if (n == 0) capture[b] = tdo;
        end
      end
      clock_tms(1'b1);
      clock_tms(1'b0);
    endtask

    // Read CWDATA capture bits 2:0 with a partial nibble, which is dropped
    task automatic cwdata_flags(output logic [3:0] capture);
      logic [255:0] data_out;
      select(IR_CWDATA);
      dr_scan(CWDATA_DR_WIDTH - 1, '0, data_out);
      capture = {1'b0, data_out[2:0]};
    endtask

  endclass

endpackage
