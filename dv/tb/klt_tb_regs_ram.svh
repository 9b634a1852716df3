// Register RAM views for testbenches
//
// The includer defines REG_MEM(ram, row, column) as the path of one macro's
// memory array, because the RAMs sit at another depth in every testbench.

// Tiling of the working and backup RAMs: rows of 64 words by two columns of
// 21 bits
localparam int unsigned REG_MACRO_WORDS = 64;
localparam int unsigned REG_MACRO_W = 21;
localparam int unsigned REG_MACRO_ROWS = 3;

function automatic logic [2*REG_MACRO_W-1:0] reg_ram_word(bit backup, int unsigned slot);
  int unsigned address;
  address = slot % REG_MACRO_WORDS;
  case ({
    backup, 2'(slot / REG_MACRO_WORDS)
  })
    3'b000:  return {`REG_MEM(u_working, 0, 1) [address], `REG_MEM(u_working, 0, 0) [address]};
    3'b001:  return {`REG_MEM(u_working, 1, 1) [address], `REG_MEM(u_working, 1, 0) [address]};
    3'b010:  return {`REG_MEM(u_working, 2, 1) [address], `REG_MEM(u_working, 2, 0) [address]};
    3'b100:  return {`REG_MEM(u_backup, 0, 1) [address], `REG_MEM(u_backup, 0, 0) [address]};
    3'b101:  return {`REG_MEM(u_backup, 1, 1) [address], `REG_MEM(u_backup, 1, 0) [address]};
    3'b110:  return {`REG_MEM(u_backup, 2, 1) [address], `REG_MEM(u_backup, 2, 0) [address]};
    default: $fatal(1, "slot %0d lies outside the register RAMs", slot);
  endcase
  return '0;
endfunction

task automatic reg_ram_flip(bit backup, int unsigned slot, logic [REG_CODE_W-1:0] mask);
  logic [REG_MACRO_W-1:0] low, high;
  int unsigned address;
  address = slot % REG_MACRO_WORDS;
  low = mask[REG_MACRO_W-1:0];
  high = REG_MACRO_W'(mask >> REG_MACRO_W);
  case ({
    backup, 2'(slot / REG_MACRO_WORDS)
  })
    3'b000: begin
      `REG_MEM(u_working, 0, 0) [address] ^= low;
      `REG_MEM(u_working, 0, 1) [address] ^= high;
    end
    3'b001: begin
      `REG_MEM(u_working, 1, 0) [address] ^= low;
      `REG_MEM(u_working, 1, 1) [address] ^= high;
    end
    3'b010: begin
      `REG_MEM(u_working, 2, 0) [address] ^= low;
      `REG_MEM(u_working, 2, 1) [address] ^= high;
    end
    3'b100: begin
      `REG_MEM(u_backup, 0, 0) [address] ^= low;
      `REG_MEM(u_backup, 0, 1) [address] ^= high;
    end
    3'b101: begin
      `REG_MEM(u_backup, 1, 0) [address] ^= low;
      `REG_MEM(u_backup, 1, 1) [address] ^= high;
    end
    3'b110: begin
      `REG_MEM(u_backup, 2, 0) [address] ^= low;
      `REG_MEM(u_backup, 2, 1) [address] ^= high;
    end
    default: $fatal(1, "slot %0d lies outside the register RAMs", slot);
  endcase
endtask
