/* Offsets and reset values of the C register header, for the testbench. */
#include <string.h>

#if defined(__has_include)
#if __has_include("../../sw/kpu_regs.h")
#include "../../sw/kpu_regs.h"
#define KPU_HAVE_HEADER 1
#endif
#endif

#ifdef KPU_HAVE_HEADER

#define SAME(text) (strcmp(name, text) == 0)

/* Byte offset of a register, or -1 for a name the header does not know. */
int kpu_hdr_offset(const char *name, int index)
{
    /* SINGLE REGISTERS */
    if (SAME("ID")) return KPU_REG_ID;
    if (SAME("BUILD")) return KPU_REG_BUILD;
    if (SAME("COMMIT")) return KPU_REG_COMMIT;
    if (SAME("LOCK")) return KPU_REG_LOCK;
    if (SAME("STATUS")) return KPU_REG_STATUS;
    if (SAME("IRQ_EN")) return KPU_REG_IRQ_EN;
    if (SAME("TIMEBASE")) return KPU_REG_TIMEBASE;
    if (SAME("USEC_LO")) return KPU_REG_USEC_LO;
    if (SAME("USEC_HI")) return KPU_REG_USEC_HI;
    if (SAME("HW_STATE")) return KPU_REG_HW_STATE;
    if (SAME("PIN_CTRL")) return KPU_REG_PIN_CTRL;
    if (SAME("PROCHOT_FILTER")) return KPU_REG_PROCHOT_FILTER;
    if (SAME("VRHOT_FILTER")) return KPU_REG_VRHOT_FILTER;
    if (SAME("PROCHOT_SETTLE")) return KPU_REG_PROCHOT_SETTLE;
#ifdef KPU_REG_BRAKE_CTRL
    if (SAME("BRAKE_CTRL")) return KPU_REG_BRAKE_CTRL;
    if (SAME("BRAKE_FILTER")) return KPU_REG_BRAKE_FILTER;
    if (SAME("BRAKE_CAP")) return KPU_REG_BRAKE_CAP;
    if (SAME("BRAKE_RAMP")) return KPU_REG_BRAKE_RAMP;
#endif
    if (SAME("THERM_CTRL")) return KPU_REG_THERM_CTRL;
    if (SAME("THERM_T0")) return KPU_REG_THERM_T0;
    if (SAME("THERM_T1")) return KPU_REG_THERM_T1;
    if (SAME("THERM_TRIP")) return KPU_REG_THERM_TRIP;
    if (SAME("SENSOR_RANGE")) return KPU_REG_SENSOR_RANGE;
    if (SAME("SENSOR_STALE")) return KPU_REG_SENSOR_STALE;
    if (SAME("CHIP_MAX")) return KPU_REG_CHIP_MAX;
    if (SAME("DROOP_CTRL")) return KPU_REG_DROOP_CTRL;
    if (SAME("DROOP_CAP")) return KPU_REG_DROOP_CAP;
    if (SAME("CAP_PROCHOT")) return KPU_REG_CAP_PROCHOT;
    if (SAME("CAP_VRHOT")) return KPU_REG_CAP_VRHOT;
    if (SAME("CAP_THERMAL")) return KPU_REG_CAP_THERMAL;
    if (SAME("RESOLVE_CTRL")) return KPU_REG_RESOLVE_CTRL;
    if (SAME("DUTY_CTRL")) return KPU_REG_DUTY_CTRL;
    if (SAME("CAP_CURRENT")) return KPU_REG_CAP_CURRENT;
    if (SAME("DVFS_HOLD")) return KPU_REG_DVFS_HOLD;
    if (SAME("DVFS_TIMEOUT")) return KPU_REG_DVFS_TIMEOUT;
    if (SAME("PWR_WEIGHT")) return KPU_REG_PWR_WEIGHT;
    if (SAME("PWR_CTRL")) return KPU_REG_PWR_CTRL;
    if (SAME("LEAK_GRID")) return KPU_REG_LEAK_GRID;
    if (SAME("PL_SUSTAINED")) return KPU_REG_PL_SUSTAINED;
    if (SAME("PL_BURST")) return KPU_REG_PL_BURST;
    if (SAME("TEMP_TARGET")) return KPU_REG_TEMP_TARGET;
    if (SAME("GAIN_SUSTAINED")) return KPU_REG_GAIN_SUSTAINED;
    if (SAME("GAIN_BURST")) return KPU_REG_GAIN_BURST;
    if (SAME("GAIN_TEMP")) return KPU_REG_GAIN_TEMP;
    if (SAME("LOOP_MARGIN")) return KPU_REG_LOOP_MARGIN;
    if (SAME("PWR_SHORT")) return KPU_REG_PWR_SHORT;
    if (SAME("PWR_LONG")) return KPU_REG_PWR_LONG;
    if (SAME("CHIP_BUDGET")) return KPU_REG_CHIP_BUDGET;
    if (SAME("TELEM_CTRL")) return KPU_REG_TELEM_CTRL;
    if (SAME("LOG_STATUS")) return KPU_REG_LOG_STATUS;
    if (SAME("LOG_DROPPED")) return KPU_REG_LOG_DROPPED;
    if (SAME("ICC_CTRL")) return KPU_REG_ICC_CTRL;
    if (SAME("ICC_PEAK")) return KPU_REG_ICC_PEAK;
    if (SAME("ICC_SUSTAINED")) return KPU_REG_ICC_SUSTAINED;
    if (SAME("ICC_STALE")) return KPU_REG_ICC_STALE;
    if (SAME("GAIN_CURRENT")) return KPU_REG_GAIN_CURRENT;
    if (SAME("ICC_LOOP")) return KPU_REG_ICC_LOOP;

    /* INDEXED REGISTERS */
    if (SAME("STALE_STS")) return KPU_REG_STALE_STS(index);
    if (SAME("LOW_STS")) return KPU_REG_LOW_STS(index);
    if (SAME("HIGH_STS")) return KPU_REG_HIGH_STS(index);
    if (SAME("SENSOR_TRIM")) return KPU_REG_SENSOR_TRIM(index);
    if (SAME("SENSOR_VALUE")) return KPU_REG_SENSOR_VALUE(index);
    if (SAME("ZONE_MAX")) return KPU_REG_ZONE_MAX(index);
    if (SAME("DROOP_EN")) return KPU_REG_DROOP_EN(index);
    if (SAME("VF_POINT")) return KPU_REG_VF_POINT(index);
    if (SAME("PLANE_STATE")) return KPU_REG_PLANE_STATE(index);
    if (SAME("LEAK_TABLE")) return KPU_REG_LEAK_TABLE(index);
    if (SAME("SW_CAP")) return KPU_REG_SW_CAP(index);
    if (SAME("CORE_ALLOC")) return KPU_REG_CORE_ALLOC(index);
    if (SAME("ICC_STATE")) return KPU_REG_ICC_STATE(index);
    return -1;
}

/* Reset value of a register in the given build, or -1 where the header
 * gives none (live state). */
long long kpu_hdr_reset(const char *name, int index, int num_cores, int num_planes,
                        int num_sensors)
{
    if (SAME("ID")) return KPU_ID_VALUE;
    if (SAME("BUILD")) return KPU_BUILD_VALUE(num_cores, num_planes, num_sensors);
    if (SAME("COMMIT")) return KPU_COMMIT_RESET;
    if (SAME("LOCK")) return KPU_LOCK_RESET;
    if (SAME("STATUS")) return KPU_STATUS_RESET;
    if (SAME("IRQ_EN")) return KPU_IRQ_EN_RESET;
    if (SAME("TIMEBASE")) return KPU_TIMEBASE_RESET;
    if (SAME("PIN_CTRL")) return KPU_PIN_CTRL_RESET(num_planes);
    if (SAME("PROCHOT_FILTER")) return KPU_PROCHOT_FILTER_RESET;
    if (SAME("VRHOT_FILTER")) return KPU_VRHOT_FILTER_RESET;
    if (SAME("PROCHOT_SETTLE")) return KPU_PROCHOT_SETTLE_RESET;
#ifdef KPU_BRAKE_CTRL_RESET
    if (SAME("BRAKE_CTRL")) return KPU_BRAKE_CTRL_RESET;
    if (SAME("BRAKE_FILTER")) return KPU_BRAKE_FILTER_RESET;
    if (SAME("BRAKE_CAP")) return KPU_BRAKE_CAP_RESET;
    if (SAME("BRAKE_RAMP")) return KPU_BRAKE_RAMP_RESET;
#endif
    if (SAME("THERM_CTRL")) return KPU_THERM_CTRL_RESET;
    if (SAME("THERM_T0")) return KPU_THERM_T0_RESET;
    if (SAME("THERM_T1")) return KPU_THERM_T1_RESET;
    if (SAME("THERM_TRIP")) return KPU_THERM_TRIP_RESET;
    if (SAME("SENSOR_RANGE")) return KPU_SENSOR_RANGE_RESET;
    if (SAME("SENSOR_STALE")) return KPU_SENSOR_STALE_RESET;
    if (SAME("STALE_STS") || SAME("LOW_STS") || SAME("HIGH_STS")) return KPU_SENSOR_STS_RESET;
    if (SAME("SENSOR_TRIM")) return KPU_SENSOR_TRIM_RESET;
    if (SAME("DROOP_CTRL")) return KPU_DROOP_CTRL_RESET;
    if (SAME("DROOP_CAP")) return KPU_DROOP_CAP_RESET;
    if (SAME("DROOP_EN")) return KPU_DROOP_EN_RESET(num_cores, index);
    if (SAME("CAP_PROCHOT")) return KPU_CAP_PROCHOT_RESET;
    if (SAME("CAP_VRHOT")) return KPU_CAP_VRHOT_RESET;
    if (SAME("CAP_THERMAL")) return KPU_CAP_THERMAL_RESET;
    if (SAME("RESOLVE_CTRL")) return KPU_RESOLVE_CTRL_RESET;
    if (SAME("DUTY_CTRL")) return KPU_DUTY_CTRL_RESET;
    if (SAME("CAP_CURRENT")) return KPU_CAP_CURRENT_RESET;
    if (SAME("VF_POINT")) return KPU_VF_POINT_RESET;
    if (SAME("DVFS_HOLD")) return KPU_DVFS_HOLD_RESET;
    if (SAME("DVFS_TIMEOUT")) return KPU_DVFS_TIMEOUT_RESET;
    if (SAME("PWR_WEIGHT")) return KPU_PWR_WEIGHT_RESET;
    if (SAME("PWR_CTRL")) return KPU_PWR_CTRL_RESET;
    if (SAME("LEAK_GRID")) return KPU_LEAK_GRID_RESET;
    if (SAME("PL_SUSTAINED")) return KPU_PL_SUSTAINED_RESET;
    if (SAME("PL_BURST")) return KPU_PL_BURST_RESET;
    if (SAME("TEMP_TARGET")) return KPU_TEMP_TARGET_RESET;
    if (SAME("GAIN_SUSTAINED")) return KPU_GAIN_SUSTAINED_RESET;
    if (SAME("GAIN_BURST")) return KPU_GAIN_BURST_RESET;
    if (SAME("GAIN_TEMP")) return KPU_GAIN_TEMP_RESET;
    if (SAME("LOOP_MARGIN")) return KPU_LOOP_MARGIN_RESET;
    if (SAME("LEAK_TABLE")) return KPU_LEAK_TABLE_RESET;
    if (SAME("TELEM_CTRL")) return KPU_TELEM_CTRL_RESET;
    if (SAME("ICC_CTRL")) return KPU_ICC_CTRL_RESET;
    if (SAME("ICC_PEAK")) return KPU_ICC_PEAK_RESET;
    if (SAME("ICC_SUSTAINED")) return KPU_ICC_SUSTAINED_RESET;
    if (SAME("ICC_STALE")) return KPU_ICC_STALE_RESET;
    if (SAME("GAIN_CURRENT")) return KPU_GAIN_CURRENT_RESET;
    if (SAME("ICC_LOOP")) return KPU_ICC_LOOP_RESET;
    if (SAME("SW_CAP")) return KPU_SW_CAP_RESET;
    if (SAME("CORE_ALLOC")) return KPU_CORE_ALLOC_RESET;
    (void)num_sensors;
    return -1;
}

/* A field's mask, or -3 where its shift macro is not the mask's lowest bit. */
static long long field_mask(unsigned mask, unsigned shift)
{
    if (mask == 0u || shift > 31u || (mask >> shift) << shift != mask || !((mask >> shift) & 1u))
        return -3;
    return mask;
}

/* Mask of a field named REGISTER.FIELD, or -1 for a field the header does
 * not know. */
long long kpu_hdr_field(const char *name)
{
#ifdef KPU_BRAKE_CTRL_EN_MASK
    if (SAME("BRAKE_CTRL.EN")) return field_mask(KPU_BRAKE_CTRL_EN_MASK, KPU_BRAKE_CTRL_EN_SHIFT);
    if (SAME("BRAKE_FILTER.ASSERT_WIDTH"))
        return field_mask(KPU_FILTER_ASSERT_WIDTH_MASK, KPU_FILTER_ASSERT_WIDTH_SHIFT);
    if (SAME("BRAKE_FILTER.DEASSERT_WIDTH"))
        return field_mask(KPU_FILTER_DEASSERT_WIDTH_MASK, KPU_FILTER_DEASSERT_WIDTH_SHIFT);
    if (SAME("BRAKE_CAP.RATIO"))
        return field_mask(KPU_BRAKE_CAP_RATIO_MASK, KPU_BRAKE_CAP_RATIO_SHIFT);
    if (SAME("BRAKE_CAP.DUTY")) return field_mask(KPU_BRAKE_CAP_DUTY_MASK, KPU_BRAKE_CAP_DUTY_SHIFT);
    if (SAME("BRAKE_RAMP.PERIOD"))
        return field_mask(KPU_BRAKE_RAMP_PERIOD_MASK, KPU_BRAKE_RAMP_PERIOD_SHIFT);
    if (SAME("BRAKE_RAMP.STEP"))
        return field_mask(KPU_BRAKE_RAMP_STEP_MASK, KPU_BRAKE_RAMP_STEP_SHIFT);
    if (SAME("BRAKE_RAMP.DUTY_STEP"))
        return field_mask(KPU_BRAKE_RAMP_DUTY_STEP_MASK, KPU_BRAKE_RAMP_DUTY_STEP_SHIFT);
    if (SAME("STATUS.BRAKE")) return 1LL << KPU_STS_BRAKE;
    if (SAME("HW_STATE.BRAKE")) return 1LL << KPU_HW_STATE_BRAKE_SHIFT;
    if (SAME("HW_STATE.BRAKE_RAMP")) return 1LL << KPU_HW_STATE_BRAKE_RAMP_SHIFT;
#endif
    if (SAME("LOCK.PIN")) return 1LL << KPU_LOCK_PIN;
    if (SAME("CAP_CURRENT.RATIO")) return field_mask(KPU_CAP_RATIO_MASK, KPU_CAP_RATIO_SHIFT);
    if (SAME("CAP_CURRENT.DUTY")) return field_mask(KPU_CAP_DUTY_MASK, KPU_CAP_DUTY_SHIFT);
    if (SAME("ICC_CTRL.EN")) return field_mask(KPU_ICC_CTRL_EN_MASK, KPU_ICC_CTRL_EN_SHIFT);
    if (SAME("ICC_CTRL.SHIFT"))
        return field_mask(KPU_ICC_CTRL_SHIFT_MASK, KPU_ICC_CTRL_SHIFT_SHIFT);
    if (SAME("ICC_CTRL.LOOP_EN"))
        return field_mask(KPU_ICC_CTRL_LOOP_EN_MASK, KPU_ICC_CTRL_LOOP_EN_SHIFT);
    if (SAME("ICC_PEAK.LIMIT"))
        return field_mask(KPU_ICC_PEAK_LIMIT_MASK, KPU_ICC_PEAK_LIMIT_SHIFT);
    if (SAME("ICC_PEAK.HYST")) return field_mask(KPU_ICC_PEAK_HYST_MASK, KPU_ICC_PEAK_HYST_SHIFT);
    if (SAME("ICC_SUSTAINED.LIMIT"))
        return field_mask(KPU_ICC_SUSTAINED_LIMIT_MASK, KPU_ICC_SUSTAINED_LIMIT_SHIFT);
    if (SAME("ICC_STALE.STALE"))
        return field_mask(KPU_ICC_STALE_STALE_MASK, KPU_ICC_STALE_STALE_SHIFT);
    if (SAME("GAIN_CURRENT.KP")) return field_mask(KPU_GAIN_KP_MASK, KPU_GAIN_KP_SHIFT);
    if (SAME("GAIN_CURRENT.KI")) return field_mask(KPU_GAIN_KI_MASK, KPU_GAIN_KI_SHIFT);
    if (SAME("ICC_LOOP.BACKOFF"))
        return field_mask(KPU_ICC_LOOP_BACKOFF_MASK, KPU_ICC_LOOP_BACKOFF_SHIFT);
    if (SAME("ICC_STATE.SAMPLE"))
        return field_mask(KPU_ICC_STATE_SAMPLE_MASK, KPU_ICC_STATE_SAMPLE_SHIFT);
    if (SAME("ICC_STATE.VALID")) return 1LL << KPU_ICC_STATE_VALID_SHIFT;
    if (SAME("ICC_STATE.PEAK")) return 1LL << KPU_ICC_STATE_PEAK_SHIFT;
    if (SAME("ICC_STATE.STALE")) return 1LL << KPU_ICC_STATE_STALE_SHIFT;
    if (SAME("ICC_STATE.AVERAGE"))
        return field_mask(KPU_ICC_STATE_AVERAGE_MASK, KPU_ICC_STATE_AVERAGE_SHIFT);
    if (SAME("ICC_STATE.CAP")) return field_mask(KPU_ICC_STATE_CAP_MASK, KPU_ICC_STATE_CAP_SHIFT);
    if (SAME("HW_STATE.ICC_PEAK"))
        return field_mask(KPU_HW_STATE_ICC_PEAK_MASK, KPU_HW_STATE_ICC_PEAK_SHIFT);
    if (SAME("STATUS.ICC_PEAK")) return 1LL << KPU_STS_ICC_PEAK;
    if (SAME("STATUS.ICC_STALE")) return 1LL << KPU_STS_ICC_STALE;
    if (SAME("STATUS.ICC_FLOOR")) return 1LL << KPU_STS_ICC_FLOOR;
    return -1;
}

/* Window addresses and table sizes. */
long long kpu_hdr_constant(const char *name, int first, int second)
{
    if (SAME("RESIDENCY_BASE")) return KPU_RESIDENCY_BASE;
    if (SAME("RESIDENCY_LAST")) return KPU_RESIDENCY_LAST;
    if (SAME("RESIDENCY_LO")) return KPU_REG_RESIDENCY_LO(first, second);
    if (SAME("RESIDENCY_HI")) return KPU_REG_RESIDENCY_HI(first, second);
    if (SAME("EVENT_LOG_BASE")) return KPU_EVENT_LOG_BASE;
    if (SAME("EVENT_LOG_LAST")) return KPU_EVENT_LOG_LAST;
    if (SAME("EVENT_LOG")) return KPU_REG_EVENT_LOG(first);
    if (SAME("VF_POINTS")) return KPU_VF_POINTS;
    if (SAME("LEAK_POINTS")) return KPU_LEAK_POINTS;
    if (SAME("DROOP_EN_WORDS")) return KPU_DROOP_EN_WORDS(first);
    if (SAME("ICC_SHIFT_MIN")) return KPU_ICC_CTRL_SHIFT_MIN;
    if (SAME("ICC_SHIFT_MAX")) return KPU_ICC_CTRL_SHIFT_MAX;
    if (SAME("EVT_ICC_PEAK_ASSERT")) return KPU_EVT_ICC_PEAK_ASSERT;
    if (SAME("EVT_ICC_PEAK_RELEASE")) return KPU_EVT_ICC_PEAK_RELEASE;
    if (SAME("EVT_ICC_STALE")) return KPU_EVT_ICC_STALE;
    return -1;
}

#else

/* A missing header answers -2 for every name, so reg_header fails. */
int kpu_hdr_offset(const char *name, int index)
{
    (void)name;
    (void)index;
    return -2;
}

long long kpu_hdr_reset(const char *name, int index, int num_cores, int num_planes,
                        int num_sensors)
{
    (void)name;
    (void)index;
    (void)num_cores;
    (void)num_planes;
    (void)num_sensors;
    return -2;
}

long long kpu_hdr_field(const char *name)
{
    (void)name;
    return -2;
}

long long kpu_hdr_constant(const char *name, int first, int second)
{
    (void)name;
    (void)first;
    (void)second;
    return -2;
}

#endif
