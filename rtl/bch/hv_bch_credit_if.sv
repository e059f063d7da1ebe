// Output credit: the buffer reads a word only while the output has room for it and everything
// already in flight, and names each read (take)
interface hv_bch_credit_if;
  logic take;
  logic room;

  modport buffer(output take, input room);
  modport dec_out(input take, output room);
endinterface
