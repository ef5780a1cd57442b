// one possible serialization of a line, reduced to the state it leaves
class line_cand;
  int         epoch;
  int         late;
  line_data_t data;
  bit         placed[int];

  function line_cand copy();
    line_cand c = new();
    c.epoch  = epoch;
    c.late   = late;
    c.data   = data;
    c.placed = placed;
    return c;
  endfunction

  function string key();
    string s = $sformatf("%0d:%h", epoch, data);
    foreach (placed[id]) s = {s, $sformatf(",%0d", id)};
    return s;
  endfunction
endclass
