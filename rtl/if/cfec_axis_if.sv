// Payload beats from the deframer to the output stage.
interface cfec_axis_if;
  import cfec_pkg::*;

  logic tvalid;
  logic tready;
  logic [TDATA_W-1:0] tdata;
  logic [TKEEP_W-1:0] tkeep;
  logic tlast;
  logic [TUSER_W-1:0] tuser;
  logic tfirst;  // first beat of a frame, internal sideband

  modport source(output tvalid, tdata, tkeep, tlast, tuser, tfirst, input tready);
  modport sink(input tvalid, tdata, tkeep, tlast, tuser, tfirst, output tready);
endinterface
