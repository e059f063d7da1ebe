// AXI4-Stream link inside the bonded block
interface hv_stream_if #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned USER_W = 1
);
  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tlast;
  logic [USER_W-1:0] tuser;

  modport source(output tvalid, input tready, output tdata, output tlast, output tuser);
  modport sink(input tvalid, output tready, input tdata, input tlast, input tuser);
endinterface
