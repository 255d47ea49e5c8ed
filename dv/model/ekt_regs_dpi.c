/* Register header values, for the testbench that compares them with the RTL map */
#include "../../include/ekt_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int ekt_dpi_regs_header(int which, int index);

int ekt_dpi_regs_header(int which, int index)
{
    switch (which) {
    case 0: return (int)EKT_REG_ID;
    case 1: return (int)EKT_REG_CONFIG;
    case 2: return (int)EKT_REG_ENGINE_EN;
    case 3: return (int)EKT_REG_COMMIT;
    case 4: return (int)EKT_REG_IRQ_STATUS;
    case 5: return (int)EKT_REG_IRQ_ENABLE;
    case 6: return (int)EKT_REG_STATUS;
    case 7: return (int)EKT_REG_COUNT_CLEAR;
    case 8: return (int)EKT_REG_FRAMES;
    case 9: return (int)EKT_REG_FAILURES;
    case 10: return (int)EKT_REG_LENERRS;
    case 11: return (int)EKT_REG_SKIP_ROWS;
    case 12: return (int)EKT_REG_SKIP_COLS;
    case 13: return (int)EKT_REG_HIST(index);
    case 14: return (int)EKT_REG_PROF_CTRL(index);
    case 15: return (int)EKT_REG_PROF_SHORT(index);
    case 16: return (int)EKT_REG_PROF_ALPHA(index, 0);
    case 17: return (int)EKT_REG_PROF_BETA(index, 0);
    case 18: return (int)EKT_REG_ID_VALUE;
    case 19: return (int)EKT_IRQ_FRAME;
    case 20: return (int)EKT_IRQ_FAIL;
    case 21: return (int)EKT_IRQ_LENERR;
    default: return -1;
    }
}

#ifdef __cplusplus
}
#endif
