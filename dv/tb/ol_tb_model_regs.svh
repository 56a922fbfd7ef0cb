`include "ol_tb_regs.svh"

// register values as the interface specification gives them
class ol_regs_model;
  regs_desc_t regs[$];
  string name_at[bit [15:0]];

  function new();
    regs_table(regs);
    foreach (regs[i]) for (int n = 0; n < regs[i].count; n++) name_at[address(i, n)] = instance_name(i, n);
  endfunction

  function bit [15:0] address(int index, int slot);
    return regs[index].address + 16'(slot) * regs[index].stride;
  endfunction

  function string instance_name(int index, int slot);
    if (regs[index].count == 1) return regs[index].name;
    return $sformatf("%s[%0d]", regs[index].name, slot);
  endfunction

  function bit used(bit [15:0] addr);
    return name_at.exists(addr);
  endfunction

  function int find(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    $fatal(1, "register %s is not in the table", name);
    return -1;
  endfunction

  // value read once STATUS.ready is set, the block idle and the links as given
  function bit [31:0] settled_value(int index, int slot, bit [7:0] links);
    case (regs[index].name)
      "STATUS": return 32'h1;
      "PORT_STATUS": return slot == HOST ? 32'h1 : 32'(links[slot]);
      default: return regs[index].reset;
    endcase
  endfunction

  // a write with byte strobes to a register whose writable bits are mask
  function bit [31:0] after_write(bit [31:0] old, bit [31:0] data, bit [3:0] strb, bit [31:0] mask);
    bit [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~(lanes & mask)) | (data & lanes & mask);
  endfunction
endclass
