`timescale 1ps / 1ps

module kfl_adc_model (
  input  logic        cnv,
  input  logic        sck,
  input  logic        sdi,
  output logic        sdo,
  input  logic [17:0] code_i,
  input  logic        drop_i
);

  // timing, in ns
  real conv_time_ns = 235.3;
  real out_delay_ns = 3.0;
  real cnv_high_min_ns = 9.0;
  real sdi_high_min_ns = 4.5;

  // protocol checks can be switched off around a reset of the master
  bit  checks_on = 1'b1;

  // converter state, shared by the edge processes below
  // verilator lint_off MULTIDRIVENPROC
  logic [17:0] sample_code;
  logic [17:0] out_code;
  bit          converting;
  bit          dropped;
  bit          result_ready;
  bit          reading;
  int unsigned fall_count;
  int unsigned conv_id;
  realtime     cnv_rise_time;
  realtime     sdi_rise_time;
  // verilator lint_on MULTIDRIVENPROC

  // sample event for the scoreboard side
  // verilator lint_off UNUSEDSIGNAL
  // read by testbenches through hierarchical references
  event        sampled;
  // verilator lint_on UNUSEDSIGNAL

  initial begin
    sdo = 1'b1;
    converting = 1'b0;
    dropped = 1'b0;
    result_ready = 1'b0;
    reading = 1'b0;
    fall_count = 0;
    conv_id = 0;
    sample_code = '0;
    out_code = '0;
    cnv_rise_time = 0;
    sdi_rise_time = 0;
  end

  function automatic realtime ns(input real value);
    return value * 1000.0;
  endfunction

  task automatic drive_sdo(input logic value);
    // verilator lint_off ZERODLY
    // the delay is a run-time setting and never zero
    sdo <= #(ns(out_delay_ns)) value;
    // verilator lint_on ZERODLY
  endtask

  task automatic end_conversion();
    converting = 1'b0;
    if (reading && checks_on)
      $error("adc: conversion %0d ended while the previous result was still being read", conv_id);
    out_code = sample_code;
    result_ready = 1'b1;
    reading = 1'b0;
    fall_count = 0;
    if (sdi === 1'b0) begin
      reading = 1'b1;
      drive_sdo(1'b0);
    end
  endtask

  // conversion start
  always begin
    @(posedge cnv);
    if (converting && !dropped && checks_on)
      $error("adc: CNV rose while conversion %0d was running", conv_id);
    cnv_rise_time = $realtime;
    conv_id = conv_id + 1;

    // a result that was never read out is lost at the next sample
    if (!reading) result_ready = 1'b0;

    sample_code = code_i;
    dropped = (drop_i === 1'b1);
    converting = 1'b1;
    ->sampled;
    if (!dropped) begin
      fork
        begin : conversion_timer
          automatic int unsigned id = conv_id;
          // verilator lint_off ZERODLY
          #(ns(conv_time_ns));
          // verilator lint_on ZERODLY
          if (conv_id == id && converting) end_conversion();
        end
      join_none
    end
  end

  always begin
    @(negedge cnv);
    if (checks_on && conv_id > 0 && ($realtime - cnv_rise_time) < ns(cnv_high_min_ns))
      $error("adc: CNV high for %0t, below the minimum", $realtime - cnv_rise_time);
  end

  // chip select
  always begin
    @(negedge sdi);
    if (checks_on && sdi_rise_time > 0 && ($realtime - sdi_rise_time) < ns(sdi_high_min_ns))
      $error("adc: SDI high for %0t, below the minimum", $realtime - sdi_rise_time);
    if (result_ready && !reading) begin
      reading = 1'b1;
      fall_count = 0;
      drive_sdo(1'b0);
    end else begin
      drive_sdo(1'b1);
    end
  end

  always begin
    @(posedge sdi);
    sdi_rise_time = $realtime;
    if (reading) begin
      if (checks_on && fall_count != 18)
        $error("adc: readout cut short after %0d SCK falling edges", fall_count);
      reading = 1'b0;
      result_ready = 1'b0;
    end
    drive_sdo(1'b1);
  end

  // serial clock
  always begin
    @(posedge sck);
    if (checks_on && !reading) $error("adc: SCK pulse before the end of conversion");
    if (checks_on && sdi !== 1'b0) $error("adc: SCK pulse with SDI high");
  end

  always begin
    @(negedge sck);
    if (reading && sdi === 1'b0) begin
      fall_count = fall_count + 1;
      if (fall_count <= 18) begin
        drive_sdo(out_code[18-fall_count]);
      end else if (checks_on) begin
        $error("adc: SCK falling edge %0d past the last bit", fall_count);
      end
    end
  end

endmodule
