class tb_op;
  int                    id;
  int                    requester;
  fau_req_flit_t         flit;
  line_t                 line;
  int                    offset;
  int                    nbytes;
  fau_status_e           expected;
  bit                    line_op;
  longint                issue_cycle;
  longint                not_before;
  longint                send_cycle;
  longint                rsp_cycle;
  bit                    issued;
  bit                    sent;
  bit                    responded;
  bit                    overdue;
  bit                    held_for_apply;
  fau_mode_e             mode;
  fau_status_e           rsp_status;
  bit            [127:0] rsp_data;

  function fau_op_e opcode();
    return flit.hdr.opcode;
  endfunction

  function bit is_waitne();
    return flit.hdr.opcode == OP_WAITNE;
  endfunction

  function bit returns_value();
    return !flit.hdr.nr && flit.hdr.opcode <= OP_CAS;
  endfunction

  function string describe();
    return $sformatf(
        "op%0d rid=%0d tag=%0d opc=%0d size=%0d nr=%0d addr=%h a=%h b=%h",
        id,
        flit.hdr.rid,
        flit.hdr.tag,
        flit.hdr.opcode,
        flit.hdr.size,
        flit.hdr.nr,
        flit.hdr.addr,
        flit.payload[127:0],
        flit.payload[255:128]
    );
  endfunction
endclass
