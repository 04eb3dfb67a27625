// ============================================================================
// vfw_tb_regs.svh : register addresses and field packing
// ============================================================================

class vfw_regs;
  static function bit [15:0] zone_addr(int zone);
    return RegZoneCfgBase + 16'(4 * zone);
  endfunction

  static function bit [31:0] zone_word(vfw_zone_cfg_t z);
    bit [31:0] word = '0;
    word[1:0] = z.mode;
    word[3:2] = z.non_ip_action;
    word[5:4] = z.no_match_action;
    word[6]   = z.mirror;
    return word;
  endfunction

  static function bit [15:0] vlan_addr(int port, int index);
    return (port == 0 ? RegVlanMap0Base : RegVlanMap1Base) + 16'(4 * index);
  endfunction

  static function bit [31:0] vlan_word(vfw_vlan_map_t e);
    bit [31:0] word = '0;
    word[11:0]  = e.vid;
    word[19:16] = e.zone;
    word[31]    = e.valid;
    return word;
  endfunction

  static function bit [15:0] defaults_addr(int port);
    return RegZoneDefaults;
  endfunction

  static function bit [31:0] defaults_word(vfw_zone_map_t map0, vfw_zone_map_t map1, int port);
    bit [31:0] word = '0;
    word[3:0]   = map0.untagged_zone;
    word[7:4]   = map0.default_zone;
    word[11:8]  = map1.untagged_zone;
    word[15:12] = map1.default_zone;
    return word;
  endfunction

  static function bit [15:0] counter_addr(int port, int index);
    return RegCounterBase + RegCounterPort * 16'(port) + 16'(8 * index);
  endfunction
endclass
