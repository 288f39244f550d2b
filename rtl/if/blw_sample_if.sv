// Sample stream, the receiver takes every valid sample

interface blw_sample_if #(
    parameter int unsigned Width = blw_pkg::SampleW
);
  logic                    valid;
  logic signed [Width-1:0] data;

  modport tx(output valid, output data);
  modport rx(input valid, input data);
endinterface
