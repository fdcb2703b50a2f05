// Register map and field positions
package gld_regs_pkg;

  import gld_pkg::*;

  // Register addresses
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrOccupancy = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrTimeout = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrFilter = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrQuota = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrCredit = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrBusyPages = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrBusyEntries = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrStatusPeriod = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrHealth = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrLockLossLimit = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrUplinkMap = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEccInject = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrEccErrorInfo = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrPagesLost = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrUplinkCtrl = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrGlobalCounters = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrChipCounters = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrChipCountersEnd = 12'h300;
  localparam logic [ApbAddrW-1:0] AddrCam = 12'h400;
  localparam logic [ApbAddrW-1:0] AddrCamEnd = 12'h800;
  localparam logic [ApbDataW-1:0] BlockId = 32'h474C_4403;
  localparam int unsigned MaxGuarantee = Pages / NumChips;
  localparam logic [PoolAlphaW-1:0] IllegalPoolAlpha = PoolAlphaW'(7);

  // CTRL and UPLINK_CTRL fields
  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlCounterClear = 1;
  localparam int unsigned CtrlReclaim = 4;
  localparam int unsigned CtrlChipResetLsb = 8;
  localparam int unsigned CtrlForceQuarantineLsb = 16;
  localparam int unsigned CtrlReleaseLsb = 20;
  localparam int unsigned UplinkCtrlMonitorLsb = 0;
  localparam int unsigned UplinkCtrlEnableLsb = 8;

  // STATUS and OCCUPANCY fields
  localparam int unsigned StatusCommitPendingBit = 0;
  localparam int unsigned StatusBusyBit = 1;
  localparam int unsigned StatusEpochBit = 2;
  localparam int unsigned StatusTmrUpsetBit = 3;
  localparam int unsigned StatusEccFatalBit = 4;
  localparam int unsigned StatusGuaranteeAtRiskBit = 5;
  localparam int unsigned StatusLockedLsb = 8;
  localparam int unsigned StatusHealthLsb = 16;
  localparam int unsigned HealthW = $bits(gld_health_e);
  localparam int unsigned OccupancyUsedPagesLsb = 16;

  // Configuration fields above bit 0
  localparam int unsigned FilterRegionCapLsb = 16;
  localparam int unsigned QuotaPoolAlphaLsb = 16;
  localparam int unsigned CreditDepthLsb = 16;
  localparam int unsigned BusyPagesLowLsb = 16;
  localparam int unsigned BusyEntriesLowLsb = 16;
  localparam int unsigned HealthErrorsLsb = 16;

  // ECC register fields
  localparam int unsigned InjectCheckBitW = 3;
  localparam int unsigned InjectCodewordBit = 8;
  localparam int unsigned InjectDoubleBit = 9;
  localparam int unsigned InjectArmedBit = 16;
  localparam int unsigned ErrorInfoArrayLsb = 16;

  // CAM entry fields
  localparam int unsigned CamPixelMaskLsb = 16;
  localparam int unsigned CamValidBit = ApbDataW - 1;

  // Address fields
  localparam int unsigned WordLsb = 2;
  localparam int unsigned EccCounters = 2;
  localparam int unsigned AllGlobal = GlobalCounters + EccCounters + 3 * NumUplinks;
  localparam int unsigned GlobalIndexW = $clog2(AllGlobal);
  localparam int unsigned GlobalBlockLsb = WordLsb + GlobalIndexW;
  localparam int unsigned CounterIndexW = $bits(gld_chip_counter_e);
  localparam int unsigned CounterChipLsb = 7;
  localparam int unsigned CamChipLsb = 8;

  // Configuration registers, one word each from TIMEOUT to UPLINK_MAP
  localparam logic [ApbAddrW-1:0] CfgSpan = AddrUplinkMap - AddrTimeout;
  localparam int unsigned CfgWords = 32'(CfgSpan >> WordLsb) + 1;

endpackage
