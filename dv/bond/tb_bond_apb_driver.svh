// APB4 requester at the block's 14-bit address: the single-instance requester, with the window
// bits of each transfer driven beside its 12-bit offset
class tb_bond_apb_request extends tb_apb_request;
  logic [1:0] window;
endclass

class tb_bond_apb_driver extends tb_apb_driver;
  protected virtual tb_bond_if bond;

  // With vary_read_pwdata set, a read drives a new pwdata in each of its cycles, as an APB4
  // requester may, because a read transfer does not hold the write data. The counts give the
  // reads so driven and the access cycles after a wait state in which pwdata changed again.
  bit vary_read_pwdata;
  int unsigned varied_reads;
  int unsigned varied_wait_states;

  function new(virtual tb_fec_if bus, virtual tb_bond_if bond, tb_shared shared, tb_random random);
    super.new(bus, shared, random);
    this.bond = bond;
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
      bond.window <= window_of(current);
      if (vary_read_pwdata && current != null && !current.write) vary_pwdata();
    end
  endtask

  // A value that differs from the one of the cycle that ends here
  protected function void vary_pwdata();
    logic [APB_DATA_W-1:0] value = APB_DATA_W'(random.next());
    if (value === bus.pwdata) value = ~value;
    bus.pwdata <= value;
    if (!access) varied_reads++;
    else if (current.wait_states > 0) varied_wait_states++;
  endfunction

  // A request of the base class goes to the broadcast window
  protected function logic [1:0] window_of(tb_apb_request item);
    tb_bond_apb_request wide;
    if (item != null && $cast(wide, item)) return wide.window;
    return '0;
  endfunction

  task write_at(logic [BOND_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data, logic [3:0] strobe,
                output bit error);
    tb_bond_apb_request item = new();
    item.write = 1'b1;
    item.address = address[APB_ADDR_W-1:0];
    item.window = address[BOND_ADDR_W-1:APB_ADDR_W];
    item.data = data;
    item.strobe = strobe;
    transfer(item);
    error = item.error;
  endtask

  task read_at(logic [BOND_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
               output bit error);
    tb_bond_apb_request item = new();
    item.write   = 1'b0;
    item.address = address[APB_ADDR_W-1:0];
    item.window  = address[BOND_ADDR_W-1:APB_ADDR_W];
    transfer(item);
    data  = item.read_data;
    error = item.error;
  endtask
endclass
