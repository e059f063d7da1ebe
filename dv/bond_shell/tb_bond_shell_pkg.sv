// Shared definitions of the shell unit test and its instance stand-ins
package tb_bond_shell_pkg;
  import hv_pkg::*;

  // One access as an instance saw it
  typedef struct packed {
    logic valid;
    logic write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strobe;
  } access_t;

  // Contents of a stand-in's word before it is written, different in each lane
  function automatic logic [APB_DATA_W-1:0] initial_word(int lane, int index);
    return APB_DATA_W'((index + 1) * 32'h9E37_79B1) ^ APB_DATA_W'((lane + 1) * 32'h7F4A_7C15);
  endfunction

  // Offsets that an instance maps: registers and both table banks
  function automatic bit instance_mapped(logic [APB_ADDR_W-1:0] offset);
    return offset <= 12'h017 || (offset >= 12'h020 && offset <= 12'h04F) ||
        (offset >= 12'h060 && offset <= 12'h06F) || offset >= 12'h800;
  endfunction

  function automatic int unsigned word_index(logic [APB_ADDR_W-1:0] offset);
    return 32'(offset[APB_ADDR_W-1:2]);
  endfunction

  // Table words are at 0x800 and above, and their reads take one wait state
  function automatic bit table_offset(logic [APB_ADDR_W-1:0] offset);
    return offset[APB_ADDR_W-1];
  endfunction
endpackage
