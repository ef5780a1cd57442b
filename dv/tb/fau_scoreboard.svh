class fau_scoreboard;
  tb_config    cfg;
  line_model   lines  [     line_t];
  fau_region_t regions[NUM_REGIONS];

  function new(tb_config cfg);
    this.cfg = cfg;
  endfunction

  function line_model get(line_t line);
    if (!lines.exists(line)) lines[line] = new(line, cfg);
    return lines[line];
  endfunction

  function bit size_allowed(fau_op_e opcode, fau_size_e size);
    case (opcode)
      OP_CAS:     return size == SZ_D || size == SZ_Q;
      OP_BARRIER: return size != 2'd3;
      default:    return (opcode <= OP_WAITNE) && (size == SZ_W || size == SZ_D);
    endcase
  endfunction

  function bit in_region(bit [ADDR_W-1:0] addr);
    foreach (regions[i]) begin
      if (regions[i].en && regions[i].base <= addr[47:12] && addr[47:12] <= regions[i].limit) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function fau_status_e expect_status(fau_req_hdr_t hdr);
    if (hdr.opcode > OP_BARRIER || hdr.size == 2'd3 || !size_allowed(
            hdr.opcode, hdr.size
        ) || (hdr.nr && hdr.opcode >= OP_CAS)) begin
      return ST_ERR_OPCODE;
    end
    if (hdr.opcode != OP_BARRIER) begin
      if (int'(hdr.addr[3:0]) % size_bytes(hdr.size) != 0) return ST_ERR_ALIGN;
      if (!in_region(hdr.addr)) return ST_ERR_REGION;
    end else if (hdr.aux[16:8] == 0 || hdr.aux[16:8] > 256) begin
      return ST_ERR_BARRIER;
    end
    return ST_OK;
  endfunction

  function void add_op(tb_op o);
    o.expected = expect_status(o.flit.hdr);
    o.line = o.flit.hdr.addr[47:6];
    o.offset = int'(o.flit.hdr.addr[5:0]);
    o.nbytes = size_bytes(o.flit.hdr.size);
    o.line_op = o.expected == ST_OK && o.opcode() <= OP_WAITNE;
    if (o.line_op) get(o.line).add_op(o);
  endfunction

  function void response(tb_op o);
    bit status_ok;
    if (o.expected != ST_OK) status_ok = o.rsp_status == o.expected;
    else if (o.opcode() == OP_WAITNE)
      status_ok = o.rsp_status inside {ST_OK, ST_RECHECK, ST_TIMEOUT, ST_RETRY};
    else if (o.opcode() == OP_BARRIER)
      status_ok = o.rsp_status inside {ST_OK, ST_ABORTED, ST_RETRY, ST_ERR_BARRIER};
    else status_ok = o.rsp_status == ST_OK;
    if (!status_ok) begin
      tb_report::error($sformatf(
                       "%s: status %0d, expected %0d", o.describe(), o.rsp_status, o.expected));
      return;
    end
    if (o.rsp_status != ST_OK || o.flit.hdr.nr) begin
      if (o.rsp_data != 0)
        tb_report::error($sformatf(
                         "%s: status %0d with data %h", o.describe(), o.rsp_status, o.rsp_data));
    end else if (o.opcode() <= OP_WAITNE && (o.rsp_data & ~size_mask(o.flit.hdr.size)) != 0) begin
      tb_report::error($sformatf("%s: data %h wider than the operand", o.describe(), o.rsp_data));
    end
    if (o.line_op) get(o.line).response(o);
  endfunction

  function void line_in(line_t line, line_data_t data);
    get(line).line_in(data);
  endfunction

  function void line_out(line_t line, line_data_t data, longint first, longint last);
    get(line).line_out(data, first, last);
  endfunction

  function void reset();
    lines.delete();
  endfunction

  function bit final_check();
    bit ok = 1;
    foreach (lines[l]) if (!lines[l].final_check()) ok = 0;
    return ok;
  endfunction
endclass
