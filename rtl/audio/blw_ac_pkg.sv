// Word widths of the acoustic forward path

package blw_ac_pkg;

  // Four fraction bits below the sample's LSB from the crossovers on, so full scale is 2^27
  localparam int unsigned AcWordFrac = 4;
  localparam int unsigned AcFullScaleLog = blw_pkg::SampleW - 1 + AcWordFrac;
  localparam int unsigned AcXoverW = 30;
  localparam int unsigned AcWideW = 32;

  // Reduction and detector states carry eight bits below the log domain's fraction
  localparam int unsigned AcStateFrac = 8;

  // Clamp level in sample units is (mpo x AcClampScale) >> AcClampShift
  localparam int unsigned AcClampShift = 9;

endpackage
