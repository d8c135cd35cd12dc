// =============================================================================
// oq_i2c_controller.sv : I2C bus controller for the top testbench
// =============================================================================

`timescale 1ns / 1ps

module oq_i2c_controller (
    output logic o_scl,
    output logic o_sda,
    input  logic i_target_sda_low
);

  // ===========================================================================
  // Bus
  // ===========================================================================

  logic   sda_pull;
  int     rate_khz;
  real    quarter_ns;
  longint nacks;
  bit     in_transfer;

  assign o_sda = !(sda_pull || i_target_sda_low);

  initial begin
    o_scl       = 1'b1;
    sda_pull    = 1'b0;
    nacks       = 0;
    in_transfer = 0;
    set_rate(400);
  end

  // Standard, fast and fast-mode plus. Quarter periods place data changes in
  // the middle of SCL low and samples in the middle of SCL high.
  function automatic void set_rate(input int khz);
    if (!(khz inside {100, 400, 1000})) $error("i2c: rate %0d kHz is not supported", khz);
    rate_khz   = khz;
    quarter_ns = 1.0e6 / (4.0 * khz);
  endfunction

  function automatic logic [6:0] chip_address(input logic [3:0] chip_id);
    return {3'b101, chip_id};
  endfunction

  // ===========================================================================
  // Transfers
  // ===========================================================================

  // Each call of a module task is inlined by Verilator, and the tests make
  // hundreds of transfers, so the bodies are static methods of a class, which
  // it compiles once. The module tasks below only forward to them.
  class bus_tasks;

    // Bit level

    // From an idle bus the START comes at once, so that a transfer can begin
    // in the first cycle after a reset.
    static task automatic start_condition();
      if (o_scl) begin
        sda_pull = 1'b0;
      end else begin
        sda_pull = 1'b0;
        #(quarter_ns);
        o_scl = 1'b1;
        #(quarter_ns);
      end
      if (!o_sda) $error("i2c: SDA held low before START");
      sda_pull = 1'b1;
      #(2.0 * quarter_ns);
      o_scl = 1'b0;
      #(quarter_ns);
      in_transfer = 1;
    endtask

    static task automatic stop_condition();
      sda_pull = 1'b1;
      #(quarter_ns);
      o_scl = 1'b1;
      #(2.0 * quarter_ns);
      sda_pull = 1'b0;
      #(2.0 * quarter_ns);
      in_transfer = 0;
    endtask

    // Enters and leaves with SCL low, a quarter period after its falling edge.
    static task automatic clock_bit(input logic bit_out, output logic bit_in);
      sda_pull = !bit_out;
      #(quarter_ns);
      o_scl = 1'b1;
      #(quarter_ns);
      bit_in = o_sda;
      #(quarter_ns);
      o_scl = 1'b0;
      #(quarter_ns);
    endtask

    static task automatic write_byte(input logic [7:0] data, output bit acked);
      logic sampled;
      for (int i = 7; i >= 0; i--) clock_bit(data[i], sampled);
      clock_bit(1'b1, sampled);
      acked = !sampled;
      if (!acked) nacks++;
    endtask

    static task automatic read_byte(input bit ack, output logic [7:0] data);
      logic sampled;
      for (int i = 7; i >= 0; i--) begin
        clock_bit(1'b1, sampled);
        data[i] = sampled;
      end
      clock_bit(!ack, sampled);
    endtask

    // Whole transfers

    // START, device for writing and register address; ok falls at the first
    // byte that is not acknowledged, and no byte follows it
    static task automatic address_phase(input logic [6:0] device, input logic [15:0] address,
                                        output bit ok);
      bit acked;
      start_condition();
      write_byte({device, 1'b0}, acked);
      ok = acked;
      if (ok) write_byte(address[15:8], acked);
      ok &= acked;
      if (ok) write_byte(address[7:0], acked);
      ok &= acked;
    endtask

    // Every byte must be acknowledged; ok falls at the first byte that is not,
    // and the transfer then ends with STOP.
    static task automatic write_words(input logic [6:0] device, input logic [15:0] address,
                                      input logic [15:0] data[$], output bit ok);
      bit acked;
      address_phase(device, address, ok);
      foreach (data[i]) begin
        if (ok) write_byte(data[i][15:8], acked);
        ok &= acked;
        if (ok) write_byte(data[i][7:0], acked);
        ok &= acked;
      end
      stop_condition();
    endtask

    static task automatic read_words(input logic [6:0] device, input logic [15:0] address,
                                     input int count, output logic [15:0] data[$], output bit ok);
      data.delete();
      address_phase(device, address, ok);
      if (!ok) begin
        stop_condition();
        return;
      end
      read_body(device, count, data, ok);
    endtask

    // Read that continues from the current register address.
    static task automatic read_words_current(input logic [6:0] device, input int count,
                                             output logic [15:0] data[$], output bit ok);
      data.delete();
      read_body(device, count, data, ok);
    endtask

    // START here is a repeated START when SCL is already low.
    static task automatic read_body(input logic [6:0] device, input int count,
                                    inout logic [15:0] data[$], output bit ok);
      bit         acked;
      logic [7:0] high;
      logic [7:0] low;
      start_condition();
      write_byte({device, 1'b1}, acked);
      ok = acked;
      if (ok) begin
        for (int i = 0; i < count; i++) begin
          read_byte(1'b1, high);
          read_byte(i != count - 1, low);
          data.push_back({high, low});
        end
      end
      stop_condition();
    endtask

    // Write to any device; counts the bytes acknowledged, address included.
    static task automatic raw_write(input logic [6:0] device, input logic [7:0] bytes[$],
                                    output int acked_bytes);
      bit acked;
      acked_bytes = 0;
      start_condition();
      write_byte({device, 1'b0}, acked);
      if (acked) acked_bytes++;
      foreach (bytes[i]) begin
        write_byte(bytes[i], acked);
        if (acked) acked_bytes++;
      end
      stop_condition();
    endtask

  endclass

  task automatic write_words(input logic [6:0] device, input logic [15:0] address,
                             input logic [15:0] data[$], output bit ok);
    bus_tasks::write_words(device, address, data, ok);
  endtask

  task automatic read_words(input logic [6:0] device, input logic [15:0] address,
                            input int count, output logic [15:0] data[$], output bit ok);
    bus_tasks::read_words(device, address, count, data, ok);
  endtask

  task automatic read_words_current(input logic [6:0] device, input int count,
                                    output logic [15:0] data[$], output bit ok);
    bus_tasks::read_words_current(device, count, data, ok);
  endtask

  task automatic raw_write(input logic [6:0] device, input logic [7:0] bytes[$],
                           output int acked_bytes);
    bus_tasks::raw_write(device, bytes, acked_bytes);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The target may move SDA only while SCL is low.
  always @(i_target_sda_low) begin
    if (o_scl && in_transfer)
      $error("i2c: target moved SDA to %0b while SCL was high", !i_target_sda_low);
  end

  // The target holds SDA low only inside a transfer. At time 0 the target
  // drives its start-up state, which its reset clears at the first clock
  // edge, so a rise at time 0 is not a fault.
  always @(posedge i_target_sda_low) begin
    if (i_target_sda_low === 1'b1 && !in_transfer && $time > 0) begin
      $error("i2c: target pulled SDA low outside a transfer");
    end
  end

endmodule
