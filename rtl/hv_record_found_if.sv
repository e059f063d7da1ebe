// What the check record and control reads of one stage found
interface hv_record_found_if;
  import hv_pkg::*;
  import hv_stage_pkg::*;

  // Flags of the exit slot in step STEP_READ: stored in its control word, and found by its reads
  ecc_flags_t stored;
  ecc_flags_t record;
  ecc_flags_t control;

  // Counted reads in the report cycle, the one after an advance
  logic report;
  logic [RECORD_CODEWORDS-1:0] record_corrected;
  logic [RECORD_CODEWORDS-1:0] record_uncorrectable;
  logic control_corrected;
  logic control_uncorrectable;

  modport store(
      output stored,
      output record,
      output control,
      output report,
      output record_corrected,
      output record_uncorrectable,
      output control_corrected,
      output control_uncorrectable
  );
  modport events(
      input stored,
      input record,
      input control,
      input report,
      input record_corrected,
      input record_uncorrectable,
      input control_corrected,
      input control_uncorrectable
  );
endinterface
