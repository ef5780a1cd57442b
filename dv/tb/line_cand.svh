// one possible serialization of a line, reduced to the state it leaves
class line_cand;
  int         epoch;
  int         late;
  line_data_t data;
  bit         placed[int];
  longint     first_unplaced     = -1;
  string      key_text;
  tb_op       awaiting      [$];

  function line_cand copy();
    line_cand c = new();
    c.epoch          = epoch;
    c.late           = late;
    c.data           = data;
    c.placed         = placed;
    c.first_unplaced = first_unplaced;
    return c;
  endfunction

  function string key();
    if (key_text == "") begin
      key_text = $sformatf("%0d:%h", epoch, data);
      foreach (placed[id]) key_text = {key_text, $sformatf(",%0d", id)};
    end
    return key_text;
  endfunction
endclass
