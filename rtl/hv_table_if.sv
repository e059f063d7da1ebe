// Profile lookup in the compiled tables, response one cycle after the request
interface hv_table_if;
  import hv_pkg::*;

  logic request;
  logic [$clog2(BANKS)-1:0] bank;
  logic [PROFILE_W-1:0] profile;
  logic response_valid;
  logic enabled;
  profile_t compiled;

  modport requester(
      output request,
      output bank,
      output profile,
      input response_valid,
      input enabled,
      input compiled
  );
  modport provider(
      input request,
      input bank,
      input profile,
      output response_valid,
      output enabled,
      output compiled
  );
endinterface
