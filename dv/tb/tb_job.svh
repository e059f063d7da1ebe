// One frame on a descriptor stream and its data stream
class tb_job;
  int id;
  int tag;
  int bank;
  int profile;
  string profile_name;
  int length;
  int shorten;
  int flags;
  descriptor_t descriptor;

  // Made while a commit was in progress, from a profile that is the same in both banks
  bit any_bank;

  bit sent;
  bit checked;
  longint unsigned desc_cycle;

  function bit valid();
    return (flags & FLAG_VALID) != 0;
  endfunction

  function bit early();
    return (flags & FLAG_EARLY) != 0;
  endfunction

  function bit missing();
    return (flags & FLAG_MISSING) != 0;
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d profile %0d (%s, bank %0d) N %0d S %0d",
        tag,
        profile,
        profile_name,
        bank,
        length,
        shorten
    );
  endfunction
endclass
