/* zlib CRC-32 for the uplink testbench, one 32-bit word at a time, bits 7:0 first.
 * zlib is loaded at run time so that the test needs no link option of its own. */
#include <dlfcn.h>
#include <stddef.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long (*crc32_function)(unsigned long crc, const unsigned char *bytes,
                                        unsigned int length);

static crc32_function zlib_crc32;

int gld_zlib_open(void)
{
    static const char *const names[] = {"libz.so.1", "libz.so"};
    for (size_t i = 0; i < sizeof names / sizeof names[0] && !zlib_crc32; i++) {
        void *library = dlopen(names[i], RTLD_NOW | RTLD_LOCAL);
        if (library) {
            zlib_crc32 = (crc32_function)dlsym(library, "crc32");
        }
    }
    return zlib_crc32 != NULL;
}

unsigned int gld_zlib_crc32_word(unsigned int crc, unsigned int word)
{
    unsigned char bytes[4];
    bytes[0] = (unsigned char)(word & 0xff);
    bytes[1] = (unsigned char)((word >> 8) & 0xff);
    bytes[2] = (unsigned char)((word >> 16) & 0xff);
    bytes[3] = (unsigned char)((word >> 24) & 0xff);
    return (unsigned int)zlib_crc32(crc, bytes, 4);
}

unsigned int gld_zlib_crc32_check(void)
{
    static const unsigned char text[] = "123456789";
    return (unsigned int)zlib_crc32(0, text, 9);
}

#ifdef __cplusplus
}
#endif
