/* =============================================================================
 * regs_check.c : register header against the specified register map
 * ============================================================================= */

#include <stdio.h>
#include <string.h>

#include "vtnr_regs.h"

/* =============================================================================
 * Result counting
 * ============================================================================= */

static unsigned checks;
static unsigned failures;

static void check(const char *reg, const char *field, unsigned long long header,
                  unsigned long long spec, const char *section)
{
    checks++;
    if (header != spec) {
        failures++;
        printf("FAIL %-12s %-22s header 0x%08llX  specification 0x%08llX  (section %s)\n",
               reg, field, header, spec, section);
    }
}

static unsigned long long field_mask(unsigned msb, unsigned lsb)
{
    return ((1ull << (msb - lsb + 1u)) - 1u) << lsb;
}

static unsigned lowest_bit(unsigned long long mask)
{
    unsigned bit = 0;

    if (mask == 0u)
        return 64u;
    while (((mask >> bit) & 1u) == 0u)
        bit++;
    return bit;
}

/* =============================================================================
 * Field table
 * ============================================================================= */

/* Bit ranges and reset values are those of the specification. The header
 * columns hold its mask and shift. */
struct field {
    const char        *reg;
    const char        *name;
    unsigned           msb;
    unsigned           lsb;
    unsigned           reset;
    const char        *section;
    unsigned long long header_mask;
    unsigned long long header_shift;
    int                header_unsigned;
};

#define UNSIGNED32(value) _Generic((value), unsigned int: 1, default: 0)

#define FIELD(reg, name, msb, lsb, reset, section, macro) \
    { reg, name, msb, lsb, reset, section, macro##_MASK, macro##_SHIFT, UNSIGNED32(macro##_MASK) }

static const struct field fields[] = {
    /*     register     field           msb lsb reset section header */
    FIELD("VERSION",    "PATCH",           7,  0,   0, "4.2", VTNR_VERSION_PATCH),
    FIELD("VERSION",    "MINOR",          15,  8,   1, "4.2", VTNR_VERSION_MINOR),
    FIELD("VERSION",    "MAJOR",          31, 16,   1, "4.2", VTNR_VERSION_MAJOR),

    FIELD("CTRL",       "ENABLE",          0,  0,   0, "4.2", VTNR_CTRL_ENABLE),
    FIELD("CTRL",       "COMMIT",          1,  1,   0, "4.2", VTNR_CTRL_COMMIT),
    FIELD("CTRL",       "FLUSH",           2,  2,   0, "4.2", VTNR_CTRL_FLUSH),

    FIELD("STATUS",     "FRAME_DONE",      0,  0,   0, "4.2", VTNR_EV_FRAME_DONE),
    FIELD("STATUS",     "SCENE_CUT",       1,  1,   0, "4.2", VTNR_EV_SCENE_CUT),
    FIELD("STATUS",     "LENGTH_ERR",      2,  2,   0, "4.2", VTNR_EV_LENGTH_ERR),
    FIELD("STATUS",     "READ_ERR",        3,  3,   0, "4.2", VTNR_EV_READ_ERR),
    FIELD("STATUS",     "WRITE_ERR",       4,  4,   0, "4.2", VTNR_EV_WRITE_ERR),
    FIELD("STATUS",     "CONFIG_ERR",      5,  5,   0, "4.2", VTNR_EV_CONFIG_ERR),
    FIELD("STATUS",     "STATS_READY",     6,  6,   0, "4.2", VTNR_EV_STATS_READY),
    FIELD("STATUS",     "ANGLE_ERR",       7,  7,   0, "4.2", VTNR_EV_ANGLE_ERR),

    FIELD("IRQ_ENABLE", "IRQ_ENABLE",      7,  0,   0, "4.2", VTNR_EV_ALL),

    FIELD("STATE",      "ACTIVE",          0,  0,   0, "4.2", VTNR_STATE_ACTIVE),
    FIELD("STATE",      "COMMIT",          1,  1,   0, "4.2", VTNR_STATE_COMMIT),
    FIELD("STATE",      "FLUSH",           2,  2,   0, "4.2", VTNR_STATE_FLUSH),
    FIELD("STATE",      "FRAME_COUNT",    31, 16,   0, "4.2", VTNR_STATE_FRAME_COUNT),

    FIELD("READ_ERR",   "FRAME",          15,  0,   0, "4.2", VTNR_ERR_FRAME),
    FIELD("READ_ERR",   "REF",            17, 16,   0, "4.2", VTNR_ERR_REF),
    FIELD("READ_ERR",   "RESP",           19, 18,   0, "4.2", VTNR_ERR_RESP),
    FIELD("READ_ERR",   "SLOT",           22, 20,   0, "4.2", VTNR_ERR_SLOT),

    FIELD("WRITE_ERR",  "FRAME",          15,  0,   0, "4.2", VTNR_ERR_FRAME),
    FIELD("WRITE_ERR",  "RESP",           19, 18,   0, "4.2", VTNR_ERR_RESP),
    FIELD("WRITE_ERR",  "SLOT",           22, 20,   0, "4.2", VTNR_ERR_SLOT),

    FIELD("SIZE",       "WIDTH",          12,  0,  64, "4.2", VTNR_SIZE_WIDTH),
    FIELD("SIZE",       "HEIGHT",         28, 16,  64, "4.2", VTNR_SIZE_HEIGHT),

    FIELD("FORMAT",     "DEPTH",           1,  0,   0, "4.2", VTNR_FORMAT_DEPTH),
    FIELD("FORMAT",     "BLOCK16",         4,  4,   1, "4.2", VTNR_FORMAT_BLOCK16),
    FIELD("FORMAT",     "RANGE",          12,  8,  16, "4.2", VTNR_FORMAT_RANGE),
    FIELD("FORMAT",     "HISTORY",        18, 16,   5, "4.2", VTNR_FORMAT_HISTORY),
    FIELD("FORMAT",     "ANGLES",         22, 20,   1, "4.2", VTNR_FORMAT_ANGLES),

    FIELD("FILTER",     "EXCL_MULT",       7,  0,  48, "4.2", VTNR_FILTER_EXCL_MULT),
    FIELD("FILTER",     "CUT_FRACTION",   15,  8, 128, "4.2", VTNR_FILTER_CUT_FRACTION),
    FIELD("FILTER",     "PENALTY",        23, 16,   8, "4.2", VTNR_FILTER_PENALTY),

    FIELD("BLEND",      "WEIGHT",          8,  0, 256, "4.2", VTNR_BLEND_WEIGHT),

    FIELD("SPATIAL",    "ENABLE",          0,  0,   0, "4.2", VTNR_SPATIAL_ENABLE),
    FIELD("SPATIAL",    "STRENGTH",       24, 16, 256, "4.2", VTNR_SPATIAL_STRENGTH),

    FIELD("SPATIAL_EDGE", "THRESHOLD",    15,  0,  32, "4.2", VTNR_SPATIAL_EDGE_THRESHOLD),
    FIELD("SPATIAL_EDGE", "GAIN",         23, 16,  64, "4.2", VTNR_SPATIAL_EDGE_GAIN),

    FIELD("SLOTn_LO",   "BASE_LO",        31, 12,   0, "4.2", VTNR_SLOT_LO_BASE),
    FIELD("SLOTn_HI",   "BASE_HI",         7,  0,   0, "4.2", VTNR_SLOT_HI_BASE),

    FIELD("STATS[68]",  "MEAN_X",         15,  0,   0, "8.7", VTNR_STATS_MEAN_X),
    FIELD("STATS[68]",  "MEAN_Y",         31, 16,   0, "8.7", VTNR_STATS_MEAN_Y),
    FIELD("STATS[69]",  "CUT",             0,  0,   0, "8.7", VTNR_STATS_FRAME_CUT),
    FIELD("STATS[69]",  "NUMBER",         31, 16,   0, "8.7", VTNR_STATS_FRAME_NUMBER),
    FIELD("STATS[71]",  "STEER",           2,  0,   0, "8.7", VTNR_STATS_ANGLE_STEER),
    FIELD("STATS[71]",  "K",               6,  4,   0, "8.7", VTNR_STATS_ANGLE_K),
};

#define FIELD_COUNT (sizeof(fields) / sizeof(fields[0]))

/* =============================================================================
 * Register offsets
 * ============================================================================= */

struct offset {
    const char        *name;
    unsigned long long header;
    unsigned long long spec;
};

static const struct offset offsets[] = {
    { "ID",         VTNR_ID,         0x000u },
    { "VERSION",    VTNR_VERSION,    0x004u },
    { "CTRL",       VTNR_CTRL,       0x008u },
    { "STATUS",     VTNR_STATUS,     0x00Cu },
    { "IRQ_ENABLE", VTNR_IRQ_ENABLE, 0x010u },
    { "STATE",      VTNR_STATE,      0x014u },
    { "READ_ERR",   VTNR_READ_ERR,   0x018u },
    { "WRITE_ERR",  VTNR_WRITE_ERR,  0x01Cu },
    { "SIZE",       VTNR_SIZE,       0x020u },
    { "FORMAT",     VTNR_FORMAT,     0x024u },
    { "FILTER",     VTNR_FILTER,     0x028u },
    { "BLEND",      VTNR_BLEND,      0x02Cu },
    { "SPATIAL",    VTNR_SPATIAL,    0x030u },
    { "SPATIAL_EDGE", VTNR_SPATIAL_EDGE, 0x034u },
    { "SLOT0_LO",   VTNR_SLOT_LO(0), 0x040u },
    { "SLOT0_HI",   VTNR_SLOT_HI(0), 0x044u },
    { "SLOT1_LO",   VTNR_SLOT_LO(1), 0x048u },
    { "SLOT1_HI",   VTNR_SLOT_HI(1), 0x04Cu },
    { "SLOT2_LO",   VTNR_SLOT_LO(2), 0x050u },
    { "SLOT2_HI",   VTNR_SLOT_HI(2), 0x054u },
    { "SLOT3_LO",   VTNR_SLOT_LO(3), 0x058u },
    { "SLOT3_HI",   VTNR_SLOT_HI(3), 0x05Cu },
    { "SLOT4_LO",   VTNR_SLOT_LO(4), 0x060u },
    { "SLOT4_HI",   VTNR_SLOT_HI(4), 0x064u },
    { "SLOT5_LO",   VTNR_SLOT_LO(5), 0x068u },
    { "SLOT5_HI",   VTNR_SLOT_HI(5), 0x06Cu },
    { "STATS[0]",   VTNR_STATS(0),   0x400u },
    { "STATS[255]", VTNR_STATS(255), 0x7FCu },
};

#define OFFSET_COUNT (sizeof(offsets) / sizeof(offsets[0]))

/* entries of the table above before the slot registers */
#define NAMED_OFFSETS 14u

/* 12-bit APB byte address, section 2.5 */
#define APB_SPACE 0x1000u

static void check_offsets(void)
{
    unsigned long long all[NAMED_OFFSETS + 2 * 6 + 256];
    unsigned           count = 0;

    for (unsigned i = 0; i < OFFSET_COUNT; i++)
        check(offsets[i].name, "offset", offsets[i].header, offsets[i].spec, "4.1");

    check("SLOTn", "count", VTNR_NUM_SLOTS, 6u, "4.1");
    check("STATS", "base", VTNR_STATS_BASE, 0x400u, "4.1");
    check("STATS", "words", VTNR_STATS_WORDS, 256u, "4.1");

    /* every offset distinct, word aligned and inside the APB space */
    for (unsigned i = 0; i < NAMED_OFFSETS; i++)
        all[count++] = offsets[i].header;
    for (unsigned n = 0; n < 6; n++) {
        all[count++] = VTNR_SLOT_LO(n);
        all[count++] = VTNR_SLOT_HI(n);
    }
    for (unsigned word = 0; word < 256; word++)
        all[count++] = VTNR_STATS(word);

    unsigned misaligned = 0;
    unsigned outside    = 0;
    unsigned repeated   = 0;

    for (unsigned i = 0; i < count; i++) {
        misaligned += (all[i] & 3u) != 0u;
        outside    += all[i] >= APB_SPACE;
        for (unsigned j = i + 1; j < count; j++)
            repeated += all[i] == all[j];
    }
    check("map", "misaligned", misaligned, 0u, "2.5");
    check("map", "outside APB", outside, 0u, "2.5");
    check("map", "repeated", repeated, 0u, "4.1");
}

/* =============================================================================
 * Masks, shifts, overlap and fit
 * ============================================================================= */

static void check_fields(void)
{
    for (unsigned i = 0; i < FIELD_COUNT; i++) {
        const struct field *f     = &fields[i];
        unsigned long long  mask  = field_mask(f->msb, f->lsb);
        unsigned long long  shift = f->header_shift;
        unsigned            width = f->msb - f->lsb + 1u;
        char                label[64];

        snprintf(label, sizeof(label), "%s mask", f->name);
        check(f->reg, label, f->header_mask, mask, f->section);
        snprintf(label, sizeof(label), "%s shift", f->name);
        check(f->reg, label, shift, f->lsb, f->section);

        /* contiguous and inside 32 bits */
        snprintf(label, sizeof(label), "%s unsigned", f->name);
        check(f->reg, label, f->header_unsigned, 1u, "4.1");
        snprintf(label, sizeof(label), "%s above 31", f->name);
        check(f->reg, label, f->header_mask >> 32, 0u, "4.1");
        snprintf(label, sizeof(label), "%s width", f->name);
        if (shift < 32u)
            check(f->reg, label, f->header_mask >> shift, (1ull << width) - 1u, f->section);
        else
            check(f->reg, label, shift, f->lsb, f->section);

        /* reset value fits the field */
        snprintf(label, sizeof(label), "%s reset fit", f->name);
        check(f->reg, label, (unsigned long long) f->reset >> width, 0u, f->section);
    }

    /* no two fields of one register overlap */
    for (unsigned i = 0; i < FIELD_COUNT; i++) {
        for (unsigned j = i + 1; j < FIELD_COUNT; j++) {
            const struct field *a = &fields[i];
            const struct field *b = &fields[j];
            char                pair[64];

            if (strcmp(a->reg, b->reg) != 0)
                continue;
            snprintf(pair, sizeof(pair), "%s/%s", a->name, b->name);
            check(a->reg, pair, a->header_mask & b->header_mask, 0u, a->section);
        }
    }

    /* IRQ_ENABLE covers exactly the STATUS bits */
    {
        unsigned long long status = 0;

        for (unsigned i = 0; i < FIELD_COUNT; i++)
            if (strcmp(fields[i].reg, "STATUS") == 0)
                status |= fields[i].header_mask;
        check("IRQ_ENABLE", "all events", VTNR_EV_ALL_MASK, status, "4.2");
        check("STATUS", "all events", status, field_mask(7, 0), "4.2");
    }
}

/* =============================================================================
 * Field access macros
 * ============================================================================= */

static void check_access_macros(void)
{
    check("SIZE",    "WIDTH put",    VTNR_FIELD_PUT(4096u, VTNR_SIZE_WIDTH), 0x00001000u, "4.2");
    check("SIZE",    "HEIGHT put",   VTNR_FIELD_PUT(4096u, VTNR_SIZE_HEIGHT), 0x10000000u, "4.2");
    check("SIZE",    "HEIGHT get",   VTNR_FIELD_GET(0x1FFF0000u, VTNR_SIZE_HEIGHT), 0x1FFFu, "4.2");
    check("FORMAT",  "RANGE put",    VTNR_FIELD_PUT(16u, VTNR_FORMAT_RANGE), 0x00001000u, "4.2");
    check("FORMAT",  "HISTORY get",  VTNR_FIELD_GET(0x00050000u, VTNR_FORMAT_HISTORY), 5u, "4.2");
    check("FORMAT",  "ANGLES put",   VTNR_FIELD_PUT(5u, VTNR_FORMAT_ANGLES), 0x00500000u, "4.2");
    check("STATS",   "K get",        VTNR_FIELD_GET(0x00000035u, VTNR_STATS_ANGLE_K), 3u, "8.7");
    check("STATS",   "STEER get",    VTNR_FIELD_GET(0x00000035u, VTNR_STATS_ANGLE_STEER), 5u, "8.7");
    check("BLEND",   "WEIGHT put",   VTNR_FIELD_PUT(256u, VTNR_BLEND_WEIGHT), 0x00000100u, "4.2");
    check("VERSION", "MAJOR get",    VTNR_FIELD_GET(0x00010100u, VTNR_VERSION_MAJOR), 1u, "4.2");
    check("VERSION", "MINOR get",    VTNR_FIELD_GET(0x00010100u, VTNR_VERSION_MINOR), 1u, "4.2");
    check("VERSION", "PATCH get",    VTNR_FIELD_GET(0x00010100u, VTNR_VERSION_PATCH), 0u, "4.2");
    check("SPATIAL", "STRENGTH put", VTNR_FIELD_PUT(256u, VTNR_SPATIAL_STRENGTH), 0x01000000u, "4.2");
    check("SPATIAL_EDGE", "GAIN put", VTNR_FIELD_PUT(16u, VTNR_SPATIAL_EDGE_GAIN), 0x00100000u, "4.2");
    check("READ_ERR", "SLOT get",    VTNR_FIELD_GET(0x00500000u, VTNR_ERR_SLOT), 5u, "4.2");
    check("READ_ERR", "RESP put",    VTNR_FIELD_PUT(3u, VTNR_ERR_RESP), 0x000C0000u, "4.2");
}

/* =============================================================================
 * Identification and reset values
 * ============================================================================= */

static unsigned long long spec_reset(const char *reg)
{
    unsigned long long value = 0;

    for (unsigned i = 0; i < FIELD_COUNT; i++)
        if (strcmp(fields[i].reg, reg) == 0)
            value |= (unsigned long long) fields[i].reset << fields[i].lsb;
    return value;
}

static void check_reset_fields(const char *reg, unsigned long long header)
{
    for (unsigned i = 0; i < FIELD_COUNT; i++) {
        const struct field *f = &fields[i];
        char                label[64];

        if (strcmp(f->reg, reg) != 0)
            continue;
        snprintf(label, sizeof(label), "%s reset", f->name);
        check(reg, label, (header & f->header_mask) >> lowest_bit(f->header_mask), f->reset, f->section);
    }
}

static void check_values(void)
{
    check("ID",      "value", VTNR_ID_VALUE, 0x56544E52u, "4.1");
    check("VERSION", "value", VTNR_VERSION_VALUE, 0x00010100u, "4.1");
    check("VERSION", "value", VTNR_VERSION_VALUE, spec_reset("VERSION"), "4.2");
    check_reset_fields("VERSION", VTNR_VERSION_VALUE);
    check("VERSION", "MAJOR value", VTNR_VERSION_MAJOR_VALUE, 1u, "4.2");
    check("VERSION", "MINOR value", VTNR_VERSION_MINOR_VALUE, 1u, "4.2");
    check("VERSION", "PATCH value", VTNR_VERSION_PATCH_VALUE, 0u, "4.2");
    check("VERSION", "parts",
          VTNR_FIELD_PUT(VTNR_VERSION_MAJOR_VALUE, VTNR_VERSION_MAJOR)
              | VTNR_FIELD_PUT(VTNR_VERSION_MINOR_VALUE, VTNR_VERSION_MINOR)
              | VTNR_FIELD_PUT(VTNR_VERSION_PATCH_VALUE, VTNR_VERSION_PATCH),
          VTNR_VERSION_VALUE, "4.2");

    check("SIZE",    "reset", VTNR_SIZE_RESET, spec_reset("SIZE"), "4.2");
    check("FORMAT",  "reset", VTNR_FORMAT_RESET, spec_reset("FORMAT"), "4.2");
    check("FILTER",  "reset", VTNR_FILTER_RESET, spec_reset("FILTER"), "4.2");
    check("BLEND",   "reset", VTNR_BLEND_RESET, spec_reset("BLEND"), "4.2");
    check("SPATIAL", "reset", VTNR_SPATIAL_RESET, spec_reset("SPATIAL"), "4.2");
    check("SPATIAL_EDGE", "reset", VTNR_SPATIAL_EDGE_RESET, spec_reset("SPATIAL_EDGE"), "4.2");
    check_reset_fields("SIZE", VTNR_SIZE_RESET);
    check_reset_fields("FORMAT", VTNR_FORMAT_RESET);
    check_reset_fields("FILTER", VTNR_FILTER_RESET);
    check_reset_fields("BLEND", VTNR_BLEND_RESET);
    check_reset_fields("SPATIAL", VTNR_SPATIAL_RESET);
    check_reset_fields("SPATIAL_EDGE", VTNR_SPATIAL_EDGE_RESET);
}

/* =============================================================================
 * Encodings and limits
 * ============================================================================= */

static void check_encodings(void)
{
    check("READ_ERR", "RESP SLVERR",  VTNR_RESP_SLVERR, 2u, "4.2");
    check("READ_ERR", "RESP DECERR",  VTNR_RESP_DECERR, 3u, "4.2");

    check("FORMAT", "DEPTH 8",        VTNR_DEPTH_8, 0u, "4.2");
    check("FORMAT", "DEPTH 10",       VTNR_DEPTH_10, 1u, "4.2");
    check("FORMAT", "DEPTH 12",       VTNR_DEPTH_12, 2u, "4.2");
    check("FORMAT", "DEPTH 16",       VTNR_DEPTH_16, 3u, "4.2");

    check("SIZE",   "minimum",        VTNR_SIZE_MIN, 64u, "5.2");
    check("SIZE",   "maximum",        VTNR_SIZE_MAX, 4096u, "5.2");
    check("FORMAT", "RANGE minimum",  VTNR_RANGE_MIN, 4u, "5.2");
    check("FORMAT", "RANGE maximum",  VTNR_RANGE_MAX, 16u, "5.2");
    check("FORMAT", "HISTORY min",    VTNR_HISTORY_MIN, 1u, "5.2");
    check("FORMAT", "HISTORY max",    VTNR_HISTORY_MAX, 5u, "5.2");
    check("FORMAT", "ANGLES min",     VTNR_ANGLES_MIN, 1u, "5.2");
    check("FORMAT", "ANGLES max",     VTNR_ANGLES_MAX, 5u, "5.2");
    check("BLEND",  "WEIGHT maximum", VTNR_BLEND_WEIGHT_MAX, 256u, "5.2");
    check("SPATIAL", "STRENGTH max",  VTNR_SPATIAL_STRENGTH_MAX, 256u, "5.2");
    check("SLOTn",  "alignment",      VTNR_SLOT_ALIGN, 4096u, "4.2");

    /* largest legal values fit their fields */
    check("SIZE",   "WIDTH max fit",  VTNR_FIELD_GET(VTNR_FIELD_PUT(4096u, VTNR_SIZE_WIDTH), VTNR_SIZE_WIDTH), 4096u, "5.2");
    check("SIZE",   "HEIGHT max fit", VTNR_FIELD_GET(VTNR_FIELD_PUT(4096u, VTNR_SIZE_HEIGHT), VTNR_SIZE_HEIGHT), 4096u, "5.2");
    check("FORMAT", "RANGE max fit",  VTNR_FIELD_GET(VTNR_FIELD_PUT(16u, VTNR_FORMAT_RANGE), VTNR_FORMAT_RANGE), 16u, "5.2");
    check("FORMAT", "HISTORY fit",    VTNR_FIELD_GET(VTNR_FIELD_PUT(5u, VTNR_FORMAT_HISTORY), VTNR_FORMAT_HISTORY), 5u, "5.2");
    check("FORMAT", "ANGLES fit",     VTNR_FIELD_GET(VTNR_FIELD_PUT(5u, VTNR_FORMAT_ANGLES), VTNR_FORMAT_ANGLES), 5u, "5.2");
    check("BLEND",  "WEIGHT max fit", VTNR_FIELD_GET(VTNR_FIELD_PUT(256u, VTNR_BLEND_WEIGHT), VTNR_BLEND_WEIGHT), 256u, "5.2");
    check("SPATIAL", "STRENGTH fit",  VTNR_FIELD_GET(VTNR_FIELD_PUT(256u, VTNR_SPATIAL_STRENGTH), VTNR_SPATIAL_STRENGTH), 256u, "5.2");
    check("SPATIAL_EDGE", "THRESHOLD fit", VTNR_FIELD_GET(VTNR_FIELD_PUT(0xFFFFu, VTNR_SPATIAL_EDGE_THRESHOLD), VTNR_SPATIAL_EDGE_THRESHOLD), 0xFFFFu, "4.2");
    check("READ_ERR", "SLOT 5 fit",   VTNR_FIELD_GET(VTNR_FIELD_PUT(5u, VTNR_ERR_SLOT), VTNR_ERR_SLOT), 5u, "6.1");
    check("READ_ERR", "REF 3 fit",    VTNR_FIELD_GET(VTNR_FIELD_PUT(3u, VTNR_ERR_REF), VTNR_ERR_REF), 3u, "6.2");

    /* statistics window words */
    check("STATS", "histogram first", VTNR_STATS_HIST_FIRST, 0u, "8.7");
    check("STATS", "histogram bins",  VTNR_STATS_HIST_BINS, 64u, "8.7");
    check("STATS", "exclusion first", VTNR_STATS_EXCL_FIRST, 64u, "8.7");
    check("STATS", "exclusion count", VTNR_STATS_EXCL_COUNT, 4u, "8.7");
    check("STATS", "mean v1 word",    VTNR_STATS_MEAN_V1, 68u, "8.7");
    check("STATS", "frame word",      VTNR_STATS_FRAME, 69u, "8.7");
    check("STATS", "blocks word",     VTNR_STATS_BLOCKS, 70u, "8.7");
    check("STATS", "angle word",      VTNR_STATS_ANGLE, 71u, "8.7");
}

/* =============================================================================
 * Main
 * ============================================================================= */

int main(void)
{
    check_offsets();
    check_fields();
    check_access_macros();
    check_values();
    check_encodings();

    printf("regs_check: %u checks, %u failed\n", checks, failures);
    return failures == 0u ? 0 : 1;
}
