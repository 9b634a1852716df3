// Register RAM views for testbenches
//
// The includer defines REG_MEM(ram, row, column) as the path of one macro's
// memory array, because the RAMs sit at another depth in every testbench.

// Tiling of the working and backup RAMs: two rows of 128 words in one column
// of 64 bits, of which the low 39 are used
localparam int unsigned REG_MACRO_WORDS = 128;
localparam int unsigned REG_MACRO_W = 64;
localparam int unsigned REG_MACRO_ROWS = 2;
localparam int unsigned REG_MACRO_COLUMNS = 1;

function automatic logic [REG_MACRO_W-1:0] reg_ram_word(bit backup, int unsigned slot);
  int unsigned address;
  if (slot >= REG_MACRO_ROWS * REG_MACRO_WORDS) begin
    $fatal(1, "slot %0d lies outside the register RAMs", slot);
  end
  address = slot % REG_MACRO_WORDS;
  case ({
    backup, 1'(slot / REG_MACRO_WORDS)
  })
    2'b00:   return `REG_MEM(u_working, 0, 0) [address];
    2'b01:   return `REG_MEM(u_working, 1, 0) [address];
    2'b10:   return `REG_MEM(u_backup, 0, 0) [address];
    2'b11:   return `REG_MEM(u_backup, 1, 0) [address];
    default: ;
  endcase
  return '0;
endfunction

task automatic reg_ram_flip(bit backup, int unsigned slot, logic [REG_CODE_W-1:0] mask);
  int unsigned address;
  if (slot >= REG_MACRO_ROWS * REG_MACRO_WORDS) begin
    $fatal(1, "slot %0d lies outside the register RAMs", slot);
  end
  address = slot % REG_MACRO_WORDS;
  case ({
    backup, 1'(slot / REG_MACRO_WORDS)
  })
    2'b00:   `REG_MEM(u_working, 0, 0) [address] ^= REG_MACRO_W'(mask);
    2'b01:   `REG_MEM(u_working, 1, 0) [address] ^= REG_MACRO_W'(mask);
    2'b10:   `REG_MEM(u_backup, 0, 0) [address] ^= REG_MACRO_W'(mask);
    2'b11:   `REG_MEM(u_backup, 1, 0) [address] ^= REG_MACRO_W'(mask);
    default: ;
  endcase
endtask
