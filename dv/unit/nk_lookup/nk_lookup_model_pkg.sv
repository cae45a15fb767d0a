// ============================================================================
// nk_lookup_model_pkg.sv : reference model of the lookup tables
// ============================================================================

package nk_lookup_model_pkg;

  import nk_pkg::*;

  typedef struct {
    bit          valid;
    bit          is_static;
    int unsigned age;
    int unsigned port;
    bit [11:0]   vid;
    bit [47:0]   mac;
  } be_way_t;

  class nk_lookup_model;

    int unsigned        num_vls;
    int unsigned        num_sets;
    int unsigned        set_bits;

    nk_vl_entry_t       vl_table     [];
    bit           [8:0] vlan_table   [4096];
    be_way_t            be_table     []     [4];
    bit           [2:0] pcp_map      [9   ] [8];
    bit                 learn_enable;
    int unsigned        learn_fail;

    function new(int unsigned vls, int unsigned sets);
      num_vls  = vls;
      num_sets = sets;
      set_bits = $clog2(sets);
      vl_table = new[vls];
      be_table = new[sets];
      reset();
    endfunction

    // State after the init sweep
    function void reset();
      foreach (vl_table[i]) vl_table[i] = '0;
      foreach (vlan_table[i]) vlan_table[i] = 9'h1FF;
      foreach (be_table[s, w]) be_table[s][w] = '{default: 0};
      learn_enable = 1'b1;
      learn_fail   = 0;
    endfunction

    // Set index: XOR of set_bits-wide slices of {VID, MAC} from bit 0
    function int unsigned hash(bit [11:0] vid, bit [47:0] mac);
      bit [59:0] key;
      int unsigned result;
      key    = {vid, mac};
      result = 0;
      for (int bit_index = 0; bit_index < 60; bit_index += set_bits) begin
        int unsigned slice;
        slice = 0;
        for (int k = 0; k < set_bits; k++) begin
          if (bit_index + k < 60 && key[bit_index+k]) slice |= (1 << k);
        end
        result ^= slice;
      end
      return result;
    endfunction

    function int find(bit [11:0] vid, bit [47:0] mac);
      int unsigned set_index;
      set_index = hash(vid, mac);
      for (int w = 0; w < 4; w++) begin
        if (be_table[set_index][w].valid && be_table[set_index][w].vid == vid
            && be_table[set_index][w].mac == mac) begin
          return w;
        end
      end
      return -1;
    endfunction

    function int first_free(int unsigned set_index);
      for (int w = 0; w < 4; w++) begin
        if (!be_table[set_index][w].valid) return w;
      end
      return -1;
    endfunction

    static function bit [8:0] port_bit(int unsigned port);
      return (port < 9) ? 9'(1 << port) : 9'd0;
    endfunction

    // ========================================================================
    // Classification
    // ========================================================================

    function nk_lkup_rsp_t lookup(nk_lkup_req_t req);
      nk_lkup_rsp_t rsp;
      rsp      = '0;
      rsp.port = req.port;
      if (req.critical) begin
        nk_vl_entry_t entry;
        entry     = (req.vl < num_vls) ? vl_table[req.vl] : '0;
        rsp.vl    = req.vl;
        rsp.entry = entry;
        rsp.cls   = entry.cls;
        if (!entry.valid || entry.cls == CLASS_BE || entry.in_port != req.port
            || req.da[15:12] != 0) begin
          rsp.verdict = VERDICT_VL_ERROR;
        end else begin
          rsp.verdict = VERDICT_FORWARD;
          rsp.mask    = entry.mask & ~port_bit(req.port);
          rsp.queue   = (entry.cls == CLASS_RC) ? entry.rc_queue : 3'd0;
        end
      end else begin
        bit [8:0] members;
        int       way;
        members   = vlan_table[req.vid];
        rsp.cls   = CLASS_BE;
        rsp.queue = pcp_map[req.port][req.pcp];
        way       = find(req.vid, req.da);
        if (!members[req.port]) begin
          rsp.verdict = VERDICT_VLAN;
        end else if (!req.da[40] && way >= 0) begin
          rsp.verdict = VERDICT_FORWARD;
          rsp.mask    = port_bit(be_table[hash(req.vid, req.da)][way].port) & ~port_bit(req.port);
        end else begin
          rsp.verdict = VERDICT_FORWARD;
          rsp.mask    = members & ~port_bit(req.port);
        end
      end
      return rsp;
    endfunction

    // ========================================================================
    // Host commands, return 1 on failure
    // ========================================================================

    function bit insert_static(bit [11:0] vid, bit [47:0] mac, int unsigned port);
      int unsigned set_index;
      int          way;
      set_index = hash(vid, mac);
      way       = find(vid, mac);
      if (way < 0) way = first_free(set_index);
      if (way < 0) return 1'b1;
      be_table[set_index][way] = '{
          valid: 1,
          is_static: 1,
          age: 0,
          port: port,
          vid: vid,
          mac: mac
      };
      return 1'b0;
    endfunction

    function bit delete(bit [11:0] vid, bit [47:0] mac);
      int way;
      way = find(vid, mac);
      if (way < 0) return 1'b1;
      be_table[hash(vid, mac)][way] = '{default: 0};
      return 1'b0;
    endfunction

    // ========================================================================
    // Learning and aging
    // ========================================================================

    function void learn(int unsigned port, bit [47:0] sa, bit [11:0] vid);
      int unsigned set_index;
      int          way;
      if (!learn_enable || sa[40]) return;
      set_index = hash(vid, sa);
      way       = find(vid, sa);
      if (way >= 0) begin
        if (!be_table[set_index][way].is_static) begin
          be_table[set_index][way].port = port;
          be_table[set_index][way].age  = 0;
        end
        return;
      end
      way = first_free(set_index);
      if (way < 0) begin
        learn_fail++;
        return;
      end
      be_table[set_index][way] = '{
          valid: 1,
          is_static: 0,
          age: 0,
          port: port,
          vid: vid,
          mac: sa
      };
    endfunction

    // Host view of one BE way, words 0 to 3
    function bit [31:0] be_word(int unsigned set_index, int unsigned way, int unsigned word);
      be_way_t e;
      e = be_table[set_index][way];
      case (word)
        0:       return e.mac[31:0];
        1:       return {4'd0, e.vid, e.mac[47:32]};
        2:       return {20'd0, 2'(e.age), e.is_static, e.valid, 4'd0, 4'(e.port)};
        default: return 32'd0;
      endcase
    endfunction

  endclass

endpackage
