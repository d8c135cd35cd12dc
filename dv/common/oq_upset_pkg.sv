// =============================================================================
// oq_upset_pkg.sv : single-copy upsets in triplicated registers
// =============================================================================

package oq_upset_pkg;

  localparam int COPY_BITS = 1024;

  typedef logic [COPY_BITS-1:0] oq_copy_t;

  // ---------------------------------------------------------------------------
  // Registered probes
  // ---------------------------------------------------------------------------

  // One entry per triplicated register, filled at time 0 by the bound probes
  string paths[$];
  int    widths[$];
  bit    self_correct[$];

  function automatic void register(string path, int width, bit corrects);
    paths.push_back(path);
    widths.push_back(width);
    self_correct.push_back(corrects);
  endfunction

  // Probes whose path contains every one of the given fragments
  function automatic void find(string fragments[$], ref int found[$]);
    bit all;
    found.delete();
    foreach (paths[i]) begin
      all = 1;
      foreach (fragments[f]) if (!contains(paths[i], fragments[f])) all = 0;
      if (all) found.push_back(i);
    end
  endfunction

  function automatic bit contains(string text, string part);
    if (part.len() == 0) return 1;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests served by the probe of the target path
  // ---------------------------------------------------------------------------

  string    target;
  int       target_copy;
  int       target_bit;
  event     flip_request;
  event     read_request;
  oq_copy_t read_copy[3];
  int       served;

  // Inverts one bit of one copy in the current time step; false if no probe
  // took the request
  task automatic flip(int index, int copy, int bit_index, output bit done);
    int served_before;
    done = 0;
    if (index < 0 || index >= paths.size() || bit_index >= widths[index]) return;
    served_before      = served;
    target      = paths[index];
    target_copy = copy;
    target_bit  = bit_index;
    ->flip_request;
    #0;
    done = (served == served_before + 1);
  endtask

  // Copies of one register, read at the current time step
  task automatic read(int index, output oq_copy_t copies[3]);
    target = paths[index];
    ->read_request;
    #0;
    copies = read_copy;
  endtask

  function automatic bit agree(oq_copy_t copies[3]);
    return copies[0] == copies[1] && copies[1] == copies[2];
  endfunction

  // One random bit of one random copy of a register drawn from the given
  // probes
  task automatic flip_any(int found[$], output int index, output bit done);
    index = found[$urandom_range(found.size() - 1)];
    flip(index, $urandom_range(2), $urandom_range(widths[index] - 1), done);
  endtask

  // Whether the copies of a register agree at the current time step
  task automatic settled(int index, output bit agreed);
    oq_copy_t copies[3];
    read(index, copies);
    agreed = agree(copies);
  endtask

endpackage
