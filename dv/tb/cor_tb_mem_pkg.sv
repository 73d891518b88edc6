// Memory client hooks

package cor_tb_mem_pkg;
  import cor_pkg::*;

  // Bench side of a memory client: the memory behind it and the rules for
  // refusals and error responses. Every method is called at a clock edge of
  // the client, in the order the bursts are taken, decided and answered.
  virtual class cor_tb_mem_hooks #(
      parameter int DATA_W = AXI_DATA_W
  );
    pure virtual function logic [DATA_W-1:0] read_beat(longint beat);

    pure virtual function void write_beat(longint beat, logic [DATA_W-1:0] data);

    // Tag a burst as it is taken, once
    virtual function int tag(cor_mem_req_t req, bit write);
      return 0;
    endfunction

    // Refuse a burst at its window decision, chosen as it is taken
    virtual function bit refuse(cor_mem_req_t req, int tag, bit write);
      return 0;
    endfunction

    // Answer one read beat with an error
    virtual function bit read_error(cor_mem_req_t req, int tag);
      return 0;
    endfunction

    // Answer a write burst with an error, called once at its response
    virtual function bit write_error(cor_mem_req_t req, int tag);
      return 0;
    endfunction
  endclass
endpackage
