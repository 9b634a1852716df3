// Statistics bank readout by the DMA

interface klt_stats_if;
  logic         bank_valid;
  logic         bank;
  logic         release_bank;
  logic         rd_en;
  logic [  8:0] rd_addr;
  logic [127:0] rd_data;
  logic         rd_error;
  logic [  1:0] rd_corrected;

  modport stats(
      output bank_valid,
      output bank,
      output rd_data,
      output rd_error,
      output rd_corrected,
      input release_bank,
      input rd_en,
      input rd_addr
  );
  modport dma(
      input bank_valid,
      input bank,
      input rd_data,
      input rd_error,
      input rd_corrected,
      output release_bank,
      output rd_en,
      output rd_addr
  );
endinterface
